// =============================================================================
// cpr_buffer_bind.sv : checker binds for the packet buffer
// =============================================================================

bind cpr_buffer cpr_buffer_check #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS),
    .NUM_SLOTS  (NUM_SLOTS)
) u_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .stream_cap      (cfg.stream_cap),
    .output_cap      (cfg.output_cap),
    .phase           (phase),
    .request_valid   (request_valid),
    .request_stream  (request_stream),
    .request_port    (request_port),
    .grant           (grant),
    .grant_slot      (grant_slot),
    .refuse          (refuse),
    .write_bank_write(write_bank_write),
    .write_bank      (write_bank),
    .write_address   (write_address),
    .done_valid      (done_valid),
    .done_release    (done_release),
    .done_slot       (done_slot),
    .read_req_valid  (read_req_valid),
    .read_req_ready  (read_req_ready),
    .read_req_slot   (read_req_slot),
    .read_bank_read  (read_bank_read),
    .read_bank       (read_bank),
    .read_address    (read_address),
    .free_valid      (free_valid),
    .free_ready      (free_ready),
    .free_slot       (free_slot),
    .pool            (u_freelist.pool),
    .writing         (u_freelist.writing),
    .freed           (u_freelist.freed),
    .candidate_valid (u_freelist.candidate_valid),
    .candidate       (u_freelist.candidate),
    .return_valid    (u_freelist.return_valid),
    .return_slot     (u_freelist.return_slot),
    .stream_count    (u_freelist.stream_count),
    .output_count    (u_freelist.output_count)
);

bind cpr_buffer_fifo cpr_buffer_fifo_check #(
    .DEPTH(DEPTH)
) u_check (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);
