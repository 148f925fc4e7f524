// =============================================================================
// cpr_fdw_rotor_bind.sv : binds the rotor checker
// =============================================================================

bind cpr_fdw_rotor cpr_fdw_rotor_check #(
    .ROTOR_LATENCY(ROTOR_LATENCY)
) u_rotor_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .phase_valid (phase.valid),
    .phase_gain  (phase.gain),
    .stage_valid (valid_q),
    .push        (weight_push),
    .push_weight (weight_6_q),
    .weight_valid(weight.valid),
    .weight_ready(weight.ready),
    .weight      (weight.weight),
    .count       (weight_count)
);
