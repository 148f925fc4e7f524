// =============================================================================
// cpr_fifo_bind.sv : binds the generic FIFO checker
// =============================================================================

bind cpr_fifo cpr_fifo_check #(
    .DEPTH(DEPTH)
) u_fifo_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .pop      (pop),
    .pop_valid(pop_valid),
    .count    (count)
);
