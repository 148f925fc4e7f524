// =============================================================================
// cpr_dd_ingress_bind.sv : binds the input checker
// =============================================================================

bind cpr_dd_ingress cpr_dd_ingress_check u_ingress_check (
    .clk(clk),
    .rst_n(rst_n),
    .size(cfg.size),
    .enable(cfg.enable),
    .restart(restart),
    .input_stop(cfg.input_stop),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast(s_axis_tlast),
    .s_axis_tkeep(s_axis_tkeep),
    .lookup_req_valid(lookup.req_valid),
    .lookup_rsp_valid(lookup.rsp_valid),
    .lookup_rsp_result(lookup.rsp_result),
    .lookup_rsp_copy(lookup.rsp_copy),
    .lookup_rsp_counted(lookup.rsp_counted),
    .lookup_release_valid(lookup.release_valid),
    .lookup_release_copy(lookup.release_copy),
    .packet_valid(packets.valid),
    .packet_copy(packets.copy),
    .packet_counted(packets.counted),
    .events(events),
    .stop(stop),
    .payload_open(frame_state == FRAME_PAYLOAD),
    .pipeline_busy       (stage_tag.valid || square_tag.valid || pair_tag.valid || sum_tag.valid
                          || sum_ready || stage_header || request_q || disabled_owed_q),
    .good_framing(packet_end && !packet_disabled && !packet_fault && !packet_failing),
    .result_known(result_known),
    .result_accepted(result == LOOKUP_ACCEPTED),
    .response_current(response_current),
    .response_dropped(response_dropped),
    .failing_with_count(failing_release),
    .stale_release(stale_release),
    .handover_release(handover_release),
    .disabled_demand(disabled_demand)
);
