// =============================================================================
// cpr_fdw_egress_bind.sv : binds the output checker
// =============================================================================

// The checker is bound in the top level, because the payload size comes from
// the configuration and the egress has no configuration port.
bind cpr_fdw_top cpr_fdw_egress_check u_egress_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .size            (cfg.size),
    .in_ready        (weighted_bus.ready),
    .first_beat_ready(u_egress.first_beat_ready),
    .push            (u_ingress.fifo_push),
    .push_header     (u_ingress.decide_tag.header),
    .push_last       (u_ingress.decide_tag.last),
    .tvalid          (m_axis_tvalid),
    .tready          (m_axis_tready),
    .tdata           (m_axis_tdata),
    .tkeep           (m_axis_tkeep),
    .tlast           (m_axis_tlast),
    .packet_out      (packet_out),
    .idle            (egress_idle)
);
