// =============================================================================
// cpr_remap_bind.sv : binds the remap checker
// =============================================================================

bind cpr_remap cpr_remap_check #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS)
) u_remap_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (req_valid),
    .req_ready      (req_ready),
    .rsp_valid      (rsp_valid_q),
    .rsp_result     (rsp_result_q),
    .stage1_valid   (stage1_valid_q),
    .stage2_valid   (stage2_valid_q),
    .arm            (arm),
    .rebase         (rebase),
    .retire_swap    (retire_swap),
    .armed          (armed_q),
    .retire_ready   (route.retire_ready),
    .boundary       (boundary_q),
    .g_valid        (g_valid),
    .g              (g),
    .clearing       (clearing_q),
    .shadow_read    (shadow_read),
    .shadow_write   (shadow_write),
    .write_accept   (write_accept),
    .access_index   (access_index_q),
    .access_entry   (access_entry_q),
    .copy_write     (copy_write_q),
    .copying        (table_bus.copying),
    .commit_idle    (commit_state_q == COMMIT_IDLE),
    .access_valid   (table_bus.access_valid),
    .access_done    (table_bus.access_done),
    .commit_valid   (table_bus.commit_valid),
    .commit_accepted(table_bus.commit_accepted),
    .commit_refused (table_bus.commit_refused),
    .commit_done    (events.commit_done),
    .active_record  (active_record_q),
    .shadow_record  (shadow_record_q)
);
