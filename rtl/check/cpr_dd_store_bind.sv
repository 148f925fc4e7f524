// =============================================================================
// cpr_dd_store_bind.sv : binds the store checker
// =============================================================================

bind cpr_dd_store cpr_dd_store_check #(
    .BANKS       (BANKS),
    .ADDRESS_BITS(ADDRESS_BITS)
) u_store_check (
    .clk          (clk),
    .write        (store.write),
    .write_mask   (store.write_mask),
    .write_address(store.write_address),
    .read         (store.read),
    .read_address (store.read_address),
    .read_taken   (store.read_taken),
    .read_data    (store.read_data)
);
