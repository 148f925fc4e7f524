// =============================================================================
// cpr_core_epoch_bind.sv : commit and fill bound checker bind
// =============================================================================

bind cpr_core cpr_core_epoch_check #(
    .NUM_STREAMS(NUM_STREAMS),
    .WINDOW     (WINDOW)
) u_core_epoch_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .tick_prescaler (cfg.tick_prescaler),
    .timeout        (cfg.timeout),
    .due_lag        (cfg.due_lag),
    .arm            (u_remap.arm),
    .arm_request    (u_remap.commit_boundary_q),
    .armed          (route_bus.armed),
    .boundary       (route_bus.boundary),
    .epoch          (route_bus.epoch),
    .retire_pulse   (route_bus.retire_pulse),
    .rebase_pulse   (route_bus.rebase_pulse),
    .g_valid        (route_bus.g_valid),
    .g              (route_bus.g),
    .active_attached(u_stream.active_attached),
    .shadow_attached(u_stream.shadow_attached),
    .next_expected  (u_stream.next_expected),
    .held           (u_stream.held),
    .expired        (u_stream.expired),
    .below_force    (u_stream.below_force),
    .head_flush     (u_stream.head_flush)
);
