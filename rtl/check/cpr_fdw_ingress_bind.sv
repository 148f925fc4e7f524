// =============================================================================
// cpr_fdw_ingress_bind.sv : binds the input checker
// =============================================================================

bind cpr_fdw_ingress cpr_fdw_ingress_check #(
    .DELAY_STAGES(DELAY_STAGES)
) u_ingress_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .size            (cfg.size),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tlast    (s_axis_tlast),
    .input_stop_limit(input_stop_limit),
    .stop            (stop),
    .enter_valid     (enter_valid),
    .lookup_req_valid(lookup.req_valid),
    .lookup_rsp_valid(lookup.rsp_valid),
    .beat_valid      (beat.valid),
    .beat_first      (beat.first),
    .beat_last       (beat.last),
    .beat_new_antenna(beat.new_antenna),
    .beat_antenna    (beat.antenna),
    .data_valid      (data.valid),
    .data_ready      (data.ready),
    .data_header     (data.header),
    .data_last       (data.last),
    .fifo_push       (fifo_push),
    .fifo_push_header(decide_tag.header),
    .fifo_count      (fifo_count),
    .occupancy       (occupancy),
    .stage_valid     (stage_valid),
    .epoch_valid     (epoch_valid),
    .malformed       (malformed),
    .seq_error       (seq_error),
    .unmapped        (unmapped),
    .stale           (stale),
    .input_stop      (input_stop),
    .idle            (idle)
);
