// =============================================================================
// cpr_ctrl_bind.sv : binds the control checker
// =============================================================================

bind cpr_ctrl cpr_ctrl_check #(
    .NUM_PORTS(NUM_PORTS)
) u_ctrl_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pready         (pready),
    .prdata         (prdata),
    .pslverr        (pslverr),
    .irq            (irq),
    .register_access(register_access),
    .irq_status     (irq_status_q),
    .irq_enable     (irq_enable_q),
    .cfg            (cfg),
    .locked_open    (locked_open),
    .commit_valid   (table_bus.commit_valid),
    .commit_accepted(table_bus.commit_accepted),
    .commit_refused (table_bus.commit_refused),
    .flush_valid    (flush.cmd_valid),
    .flush_ack      (flush.cmd_ack),
    .access_valid   (table_bus.access_valid),
    .access_done    (table_bus.access_done),
    .counter_clear  (counter_clear),
    .counter_index  (counter_index),
    .count          (count)
);
