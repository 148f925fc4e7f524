// =============================================================================
// cpr_fdw_ctrl_bind.sv : binds the engine control checker
// =============================================================================

bind cpr_fdw_ctrl cpr_fdw_ctrl_check u_ctrl_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .address        (address),
    .merged         (merged),
    .register_known (register_known),
    .is_counter     (is_counter),
    .pready         (pready),
    .prdata         (prdata),
    .pslverr        (pslverr),
    .irq            (irq),
    .irq_status_next(irq_status_next),
    .irq_enable_next(irq_enable_next),
    .cfg            (cfg),
    .locked_open    (locked_open),
    .commit_busy    (commit_busy),
    .commit_closing (commit_closing),
    .command_write  (command_write),
    .table_op_write (table_op_write),
    .cleared        (table_bus.cleared),
    .command_valid  (table_bus.command_valid),
    .command_refused(table_bus.command_refused),
    .access_valid   (table_bus.access_valid),
    .access_op      (table_bus.access_op),
    .access_done    (table_bus.access_done),
    .counter_clear  (counter_clear),
    .counter_index  (counter_index),
    .count          (count)
);
