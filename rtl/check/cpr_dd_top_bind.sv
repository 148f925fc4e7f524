// =============================================================================
// cpr_dd_top_bind.sv : binds the engine's pin checker
// =============================================================================

bind cpr_dd_top cpr_dd_top_check u_top_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .address      ({paddr[11:2], 2'b00}),
    .pstrb        (pstrb),
    .pready       (pready),
    .pslverr      (pslverr),
    .prdata       (prdata),
    .irq          (irq),
    .cleared      (table_bus.cleared),
    .irq_status   (u_ctrl.irq_status_q),
    .irq_enable   (u_ctrl.irq_enable_q)
);
