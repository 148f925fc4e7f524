// =============================================================================
// cpr_core_bind.sv : checker bind for the router core
// =============================================================================

bind cpr_core cpr_core_check #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS),
    .WINDOW     (WINDOW)
) u_core_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .route      (route_bus),
    .early      (early_bus),
    .commit     (commit_bus),
    .release_bus(release_bus)
);
