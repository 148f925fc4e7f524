// =============================================================================
// cpr_dd_search_bind.sv : binds the search checker
// =============================================================================

bind cpr_dd_search cpr_dd_search_check #(
    .CHANNELS(CHANNELS),
    .TRIALS  (TRIALS),
    .WIDTHS  (WIDTHS)
) u_search_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .thresh      (cfg.thresh),
    .run_max     (cfg.run_max),
    .valid       (results.valid),
    .ready       (results.ready),
    .kind        (results.kind),
    .buffer      (results.buffer),
    .output_time (results.output_time),
    .epoch       (results.epoch),
    .read        (results.read),
    .read_buffer (results.read_buffer),
    .read_trial  (results.read_trial),
    .done        (results.done),
    .done_buffer (results.done_buffer),
    .record_valid(records.valid),
    .record      (records.record),
    .events      (events),
    .clearing    (clearing),
    .ram_enable  (ram_enable),
    .ram_write   (ram_write),
    .ram_address (ram_address)
);
