// =============================================================================
// cpr_dd_report_bind.sv : binds the report checker
// =============================================================================

bind cpr_dd_report cpr_dd_report_check u_report_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .record_valid(records.valid),
    .record      (records.record),
    .events      (events),
    .push        (push),
    .pop         (pop),
    .queue_valid (queue_valid),
    .queue_count (queue_count),
    .out_valid   (out_valid),
    .tvalid      (m_axis_tvalid),
    .tready      (m_axis_tready),
    .tdata       (m_axis_tdata),
    .tlast       (m_axis_tlast)
);
