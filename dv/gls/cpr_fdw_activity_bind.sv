// =============================================================================
// cpr_fdw_activity_bind.sv : activity window bound to the engine netlist
// =============================================================================

bind cpr_fdw_top cpr_activity_window #(
    .PORTS(1)
) u_activity_window (
    .clk         (clk),
    .rst_n       (rst_n),
    .input_beats (s_axis_tvalid && s_axis_tready),
    .output_beats(m_axis_tvalid && m_axis_tready)
);
