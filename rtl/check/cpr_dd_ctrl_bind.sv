// =============================================================================
// cpr_dd_ctrl_bind.sv : binds the engine control checker
// =============================================================================

bind cpr_dd_ctrl cpr_dd_ctrl_check #(
    .KLIM_MAX(KLIM_MAX)
) u_ctrl_check (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .address           (address),
    .register_known    (register_known),
    .pready            (pready),
    .prdata            (prdata),
    .pslverr           (pslverr),
    .irq               (irq),
    .cfg               (cfg),
    .restart           (restart),
    .command_write     (command_write),
    .op_write          (op_write),
    .cleared           (tables.cleared),
    .command_valid     (tables.command_valid),
    .command_done      (tables.command_done),
    .op_valid          (tables.op_valid),
    .mean_read         (means.read),
    .counter_clear     (counter_clear),
    .counter_index     (counter_index),
    .counters_clear_all(counters_clear_all),
    .count             (count),
    .irq_status        (irq_status_q),
    .irq_enable        (irq_enable_q),
    .irq_set           (irq_set),
    .irq_clear         (irq_clear)
);
