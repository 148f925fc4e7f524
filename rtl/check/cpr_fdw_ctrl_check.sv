// =============================================================================
// cpr_fdw_ctrl_check.sv : assertions bound to cpr_fdw_ctrl
// =============================================================================

module cpr_fdw_ctrl_check
  import cpr_fdw_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic    [APB_ADDR_BITS-1:0] paddr,
    input logic    [             31:0] pwdata,
    input logic                        pready,
    input logic    [             31:0] prdata,
    input logic                        pslverr,
    input logic                        irq,
    input logic    [       CAUSES-1:0] irq_status_next,
    input logic    [       CAUSES-1:0] irq_enable_next,
    input config_t                     cfg,
    input logic                        locked_open,
    input logic                        command_write,
    input logic                        table_op_write,
    input logic                        cleared,
    input logic                        command_valid,
    input logic                        command_refused,
    input logic                        access_valid,
    input logic                        access_done,
    input logic                        counter_clear,
    input logic    [              3:0] counter_index,
    input logic    [             31:0] count          [COUNTERS]
);

  // The lag, jump and idle fields have no rule to check
  logic unused_fields;
  assign unused_fields = ^{cfg.lag, cfg.jump, cfg.idle};

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && !irq && (prdata == '0));

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_ready_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_data_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) prdata != '0 |-> pready && !pwrite);

  a_registers_without_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !command_write && !table_op_write |-> pready);

  a_command_without_wait_once_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) command_write && cleared |-> pready);

  a_command_waits_for_clear :
  assert property (@(posedge clk) disable iff (!rst_n) command_write && !cleared |-> !pready);

  // Master side, as the APB protocol requires of the testbench or the system
  a_master_holds_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  a_master_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $past(
      psel && !penable
  ) || $past(
      psel && penable && !pready
  ) || !$past(
      rst_n
  ));

  // ---------------------------------------------------------------------------
  // Commands and table operations
  // ---------------------------------------------------------------------------
  a_command_answered_in_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_valid |-> pready && (pslverr == command_refused));

  a_command_once :
  assert property (@(posedge clk) disable iff (!rst_n) command_valid |=> !command_valid);

  a_command_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) command_valid |-> cleared);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && !access_done |=> access_valid);

  a_access_completes_apb :
  assert property (@(posedge clk) disable iff (!rst_n) access_done |-> pready);

  // ---------------------------------------------------------------------------
  // Registers, counters and interrupt
  // ---------------------------------------------------------------------------
  a_locked_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !locked_open |=> $stable(
      {cfg.version, cfg.size, cfg.antennas_log2, cfg.channels_log2, cfg.shift, cfg.channel_step}
  ));

  a_layout_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg.size != SIZE_NONE)
      && (4'(cfg.antennas_log2) + 4'(cfg.channels_log2) <= 4'(payload_log2(
      cfg.size
  ))));

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    logic [31:0] value;
    logic        clear;

    assign value = count[counter];
    assign clear = counter_clear && (counter_index == 4'(counter));

    a_counter_only_rises :
    assert property (@(posedge clk) disable iff (!rst_n) !clear |=> value >= $past(value));

    a_counter_clears :
    assert property (@(posedge clk) disable iff (!rst_n) clear |=> value == '0);
  end

  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status_next & irq_enable_next)
  ));

endmodule
