// =============================================================================
// cpr_fdw_ctrl_check.sv : assertions bound to cpr_fdw_ctrl
// =============================================================================

module cpr_fdw_ctrl_check
  import cpr_fdw_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic      [APB_ADDR_BITS-1:0] paddr,
    input logic      [             31:0] pwdata,
    input logic      [              3:0] pstrb,
    input logic      [APB_ADDR_BITS-1:0] address,
    input logic      [             31:0] merged,
    input logic                          register_known,
    input logic                          is_counter,
    input logic                          pready,
    input logic      [             31:0] prdata,
    input logic                          pslverr,
    input logic                          irq,
    input logic      [       CAUSES-1:0] irq_status_next,
    input logic      [       CAUSES-1:0] irq_enable_next,
    input config_t                       cfg,
    input logic                          locked_open,
    input logic                          commit_busy,
    input logic                          commit_closing,
    input logic                          command_write,
    input logic                          table_op_write,
    input logic                          cleared,
    input logic                          command_valid,
    input logic                          command_refused,
    input logic                          access_valid,
    input table_op_e                     access_op,
    input logic                          access_done,
    input logic                          counter_clear,
    input logic      [              3:0] counter_index,
    input logic      [             31:0] count          [COUNTERS]
);

  // The idle field and the top byte of a write have no rule to check
  logic unused_fields;
  assign unused_fields = ^{cfg.idle, merged[31:JUMP_BITS]};

  logic access;
  logic write;

  assign access = psel && penable;
  assign write  = access && pwrite;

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

  a_unmapped_address_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !register_known |-> pready && !pslverr && (prdata == '0));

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

  a_command_without_commit_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_write && cleared && !pwdata[0] |-> !command_valid && !pslverr);

  a_command_once :
  assert property (@(posedge clk) disable iff (!rst_n) command_valid |=> !command_valid);

  a_command_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) command_valid |-> cleared);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && !access_done |=> access_valid);

  a_busy_clears_with_done_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_closing |-> commit_busy && irq_status_next[CAUSE_COMMIT_DONE]);

  a_busy_clears_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) commit_closing |=> !commit_busy);

  a_busy_falls_only_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      commit_busy
  ) |-> $past(
      commit_closing
  ));

  a_no_command_while_closing :
  assert property (@(posedge clk) disable iff (!rst_n) commit_closing |-> !command_valid);

  // A write or shadow read that completes while busy is set is refused
  a_no_shadow_access_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_op_write && pready && commit_busy
      && ((pwdata[1:0] == TABLE_OP_WRITE) || (pwdata[1:0] == TABLE_OP_READ_SHADOW)) |-> pslverr);

  a_no_shadow_operation_while_closing :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_closing && access_valid |-> (access_op != TABLE_OP_WRITE)
      && (access_op != TABLE_OP_READ_SHADOW));

  a_access_completes_apb :
  assert property (@(posedge clk) disable iff (!rst_n) access_done |-> pready);

  // ---------------------------------------------------------------------------
  // Registers, counters and interrupt
  // ---------------------------------------------------------------------------
  a_locked_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !locked_open |=> $stable(
      {cfg.version, cfg.size, cfg.antennas_log2, cfg.channels_log2, cfg.shift, cfg.channel_step}
  ));

  a_lag_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.lag <= 16'h7FFF);

  a_jump_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.jump != '0);

  a_lag_range_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && (address == REG_LAG) && (merged[LAG_BITS-1:0] > 16'h7FFF) |-> pslverr);

  a_jump_range_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && (address == REG_JUMP) && (merged[JUMP_BITS-1:0] == '0) |-> pslverr);

  a_counter_clear_needs_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && is_counter && (pstrb != 4'hF) |-> pslverr && !counter_clear);

  a_layout_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg.size != SIZE_NONE)
      && (4'(cfg.antennas_log2) + 4'(cfg.channels_log2) <= 4'(payload_log2(
      cfg.size
  ))));

  // Counters and clears are gathered at module level. A net declared in a
  // generate block has its sampled history ($past, or the antecedent of |=>)
  // taken from the first iteration in Verilator 5.052.
  logic [COUNTERS-1:0][31:0] count_value;
  logic [COUNTERS-1:0]       count_clear;

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      count_value[counter] = count[counter];
      count_clear[counter] = counter_clear && (counter_index == 4'(counter));
    end
  end

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    a_counter_only_rises :
    assert property (@(posedge clk) disable iff (!rst_n)
        !count_clear[counter] |=> count_value[counter] >= $past(
        count_value[counter]
    ));

    a_counter_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_clear[counter] |=> count_value[counter] == '0);
  end

  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status_next & irq_enable_next)
  ));

endmodule
