// =============================================================================
// cpr_activity_bind.sv : activity window bound to the netlist top
// =============================================================================

bind cpr_top cpr_activity_window u_activity_window (
    .clk(clk),
    .rst_n(rst_n),
    .input_beats({
      s3_axis_tvalid && s3_axis_tready,
      s2_axis_tvalid && s2_axis_tready,
      s1_axis_tvalid && s1_axis_tready,
      s0_axis_tvalid && s0_axis_tready
    }),
    .output_beats({
      m3_axis_tvalid && m3_axis_tready,
      m2_axis_tvalid && m2_axis_tready,
      m1_axis_tvalid && m1_axis_tready,
      m0_axis_tvalid && m0_axis_tready
    })
);
