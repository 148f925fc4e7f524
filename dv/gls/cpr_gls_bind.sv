// =============================================================================
// cpr_gls_bind.sv : known-value checker bound to the netlist top
// =============================================================================

bind cpr_top cpr_known_check u_known_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .s0_axis_tready(s0_axis_tready),
    .s1_axis_tready(s1_axis_tready),
    .s2_axis_tready(s2_axis_tready),
    .s3_axis_tready(s3_axis_tready),
    .m0_axis_tvalid(m0_axis_tvalid),
    .m1_axis_tvalid(m1_axis_tvalid),
    .m2_axis_tvalid(m2_axis_tvalid),
    .m3_axis_tvalid(m3_axis_tvalid),
    .m0_axis_tlast (m0_axis_tlast),
    .m1_axis_tlast (m1_axis_tlast),
    .m2_axis_tlast (m2_axis_tlast),
    .m3_axis_tlast (m3_axis_tlast),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq)
);
