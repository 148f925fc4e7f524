// =============================================================================
// cpr_egress_bind.sv : binds the output port checker
// =============================================================================

bind cpr_egress cpr_egress_check #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .TAG_DEPTH (TAG_DEPTH),
    .FREE_DEPTH(FREE_DEPTH)
) u_egress_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .size_code        (cfg.size_code),
    .tvalid           (m_axis_tvalid),
    .tready           (m_axis_tready),
    .tdata            (m_axis_tdata),
    .tkeep            (m_axis_tkeep),
    .tlast            (m_axis_tlast),
    .release_valid    (release_bus.req_valid),
    .release_ready    (release_bus.req_ready),
    .release_stream   (release_bus.req_stream),
    .release_rsp_valid(release_bus.rsp_valid),
    .release_rsp_fill (release_bus.rsp_fill),
    .release_rsp_slot (release_bus.rsp_slot),
    .release_rsp_seq  (release_bus.rsp_seq),
    .release_rsp_route(release_bus.rsp_route),
    .release_rsp_epoch(release_bus.rsp_epoch),
    .enabled          (enabled),
    .response_kept    (rsp_keep),
    .read_valid       (read.req_valid),
    .read_slot        (read.req_slot),
    .read_rsp_valid   (read.rsp_valid),
    .free_valid       (read.free_valid),
    .free_ready       (read.free_ready),
    .free_slot        (read.free_slot),
    .fifo_count       (fifo_count),
    .tag_count        (tag_count),
    .free_count       (free_count),
    .free_held        (free_held),
    .discard_total    (discard_total)
);
