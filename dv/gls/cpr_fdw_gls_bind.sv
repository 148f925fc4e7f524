// =============================================================================
// cpr_fdw_gls_bind.sv : known-value checker bound to the engine netlist
// =============================================================================

bind cpr_fdw_top cpr_fdw_known_check u_known_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tlast (m_axis_tlast),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq)
);
