// =============================================================================
// cpr_core_bind.sv : checker bind for the router core
// =============================================================================

bind cpr_core cpr_core_check #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS),
    .WINDOW     (WINDOW),
    .NUM_SLOTS  (NUM_SLOTS)
) u_core_check (
    .clk                 (clk),
    .rst_n               (rst_n),
    .route               (route_bus),
    .early               (early_bus),
    .commit              (commit_bus),
    .release_bus         (release_bus),
    .slot                (slot_bus),
    .write               (write_bus),
    .read                (read_bus),
    .list_pool           (u_buffer.u_freelist.pool),
    .list_freed          (u_buffer.u_freelist.freed),
    .list_candidate_valid(u_buffer.u_freelist.candidate_valid),
    .list_candidate      (u_buffer.u_freelist.candidate),
    .list_return_valid   (u_buffer.u_freelist.return_valid),
    .list_return_slot    (u_buffer.u_freelist.return_slot),
    .done_valid          (u_buffer.u_freelist.done_valid),
    .done_release        (u_buffer.u_freelist.done_release),
    .done_slot           (u_buffer.u_freelist.done_slot),
    .output_enable       (cfg.output_enable),
    .m_axis_tvalid       (m_axis_tvalid),
    .m_axis_tready       (m_axis_tready),
    .m_axis_tdata        (m_axis_tdata),
    .m_axis_tlast        (m_axis_tlast)
);
