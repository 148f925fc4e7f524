// =============================================================================
// cpr_fdw_phase_bind.sv : binds the phase checker
// =============================================================================

bind cpr_fdw_phase cpr_fdw_phase_check #(
    .PHASE_LATENCY(PHASE_LATENCY),
    .RANGE_LATENCY(RANGE_STAGE + 1)
) u_phase_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .beat_valid      (beat.valid),
    .beat_first      (beat.first),
    .beat_last       (beat.last),
    .beat_new_antenna(beat.new_antenna),
    .beat_copy       (beat.copy),
    .read_valid      (model.read_valid),
    .entry_valid     (entry_valid),
    .phase_valid     (phase.valid),
    .range_error     (range_error)
);
