// =============================================================================
// cpr_fdw_top_bind.sv : binds the engine's top-level checker
// =============================================================================

bind cpr_fdw_top cpr_fdw_top_check u_top_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_taken        (s_axis_tvalid && s_axis_tready),
    .in_last         (s_axis_tlast),
    .out_taken       (m_axis_tvalid && m_axis_tready),
    .out_data        (m_axis_tdata),
    .out_last        (m_axis_tlast),
    .out_ready       (m_axis_tready),
    .engine_idle     (engine_idle),
    .lookup_valid    (lookup_bus.req_valid),
    .lookup_seq      (lookup_bus.req_seq),
    .lookup_counted  (u_tables.u_commit.lookup_counted),
    .answer_valid    (lookup_bus.rsp_valid),
    .answer_result   (lookup_bus.rsp_result),
    .answer_copy     (lookup_bus.rsp_copy),
    .answer_epoch    (lookup_bus.rsp_epoch),
    .model_read      (model_bus.read_valid),
    .model_copy      (model_bus.read_copy),
    .beat_valid      (beat_bus.valid),
    .beat_last       (beat_bus.last),
    .armed           (table_bus.commit_armed),
    .retiring        (table_bus.commit_busy && !table_bus.commit_armed && !u_tables.copying),
    .active          (u_tables.active),
    .epoch           (table_bus.epoch),
    .boundary        (table_bus.boundary),
    .swap            (u_tables.u_commit.swap),
    .command_accepted(table_bus.command_valid && !table_bus.command_refused),
    .seq_error_now   (u_tables.u_commit.lookup_seq_error),
    .lag             (cfg.lag),
    .header_failed   (u_ingress.decide_header && !u_ingress.decide_tag.header_ok),
    .seq_error       (seq_error),
    .unmapped        (unmapped),
    .stale           (stale)
);
