// =============================================================================
// cpr_dd_ctrl_check.sv : assertions bound to cpr_dd_ctrl
// =============================================================================

module cpr_dd_ctrl_check
  import cpr_dd_pkg::*;
#(
    parameter int KLIM_MAX = KLIM_MAX_FULL
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic [APB_ADDR_BITS-1:0] paddr,
    input logic [             31:0] pwdata,
    input logic [APB_ADDR_BITS-1:0] address,
    input logic                     register_known,
    input logic                     pready,
    input logic [             31:0] prdata,
    input logic                     pslverr,
    input logic                     irq,

    input config_t cfg,
    input logic    restart,

    input logic command_write,
    input logic op_write,
    input logic cleared,
    input logic command_valid,
    input logic command_done,
    input logic op_valid,
    input logic mean_read,

    input logic                        counter_clear,
    input logic [$clog2(COUNTERS)-1:0] counter_index,
    input logic                        counters_clear_all,
    input logic [                31:0] count             [COUNTERS],
    input logic [          CAUSES-1:0] irq_status,
    input logic [          CAUSES-1:0] irq_enable,
    input logic [          CAUSES-1:0] irq_set,
    input logic [          CAUSES-1:0] irq_clear
);

  localparam int INDEX_BITS = $clog2(COUNTERS);

  // Settings without a rule here
  logic unused_fields;
  assign unused_fields = ^{
    cfg.version,
    cfg.power_shift,
    cfg.norm_shift,
    cfg.mean_rate,
    cfg.d0,
    cfg.input_stop,
    cfg.thresh,
    cfg.scales
  };

  logic access;
  logic was_running_q;

  assign access = psel && penable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_running_q <= 1'b0;
    end else begin
      was_running_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && !irq && (prdata == '0));

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_ready_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access);

  a_data_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) prdata != '0 |-> pready && !pwrite);

  a_registers_without_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !command_write && !op_write |-> pready);

  a_command_waits_for_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      (command_write || op_write) && !cleared |-> !pready);

  a_command_without_commit_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_write && cleared && !pwdata[COMMAND_COMMIT] |-> pready);

  a_unmapped_address_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !register_known |-> pready && !pslverr && (prdata == '0));

  // Master side, as the APB protocol requires of the testbench or the system
  a_master_holds_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // ---------------------------------------------------------------------------
  // Requests to the tables and the bins
  // ---------------------------------------------------------------------------
  a_command_request_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_valid && !command_done |=> !command_valid);

  a_command_request_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) command_valid |-> command_write && cleared);

  a_operation_request_once :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid || mean_read |=> !op_valid
      && !mean_read);

  a_operation_request_in_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid || mean_read |-> op_write && cleared && !(op_valid && mean_read));

  a_restart_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart |-> (command_write && pwdata[COMMAND_REBASE])
      || (access && pwrite && (address == REG_CONTROL)));

  a_restart_once :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> !restart);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  a_locked_while_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.enable |=> $stable(
      {
        cfg.version,
        cfg.size,
        cfg.inputs_log2,
        cfg.channels_log2,
        cfg.power_shift,
        cfg.norm_shift,
        cfg.mean_rate,
        cfg.d0,
        cfg.klim,
        cfg.jump
      }
  ));

  a_klim_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cfg.klim) <= KLIM_MAX);

  a_jump_not_zero :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.jump != '0);

  a_run_max_not_zero :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.run_max != '0);

  a_layout_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg.size != SIZE_NONE)
      && (4'(cfg.inputs_log2) + 4'(cfg.channels_log2) <= 4'(payload_log2(
      cfg.size
  ))) && (4'(cfg.channels_log2) + 4'd2 <= 4'(payload_log2(
      cfg.size
  ))));

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Counters and clears are gathered at module level. A net declared in a
  // generate block has its sampled history taken from the first iteration
  // in Verilator 5.052.
  logic [COUNTERS-1:0][31:0] count_value;
  logic [COUNTERS-1:0]       count_clear;

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      count_value[counter] = count[counter];
      count_clear[counter] = counters_clear_all
                          || (counter_clear && (counter_index == INDEX_BITS'(counter)));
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

  // ---------------------------------------------------------------------------
  // Causes and interrupt
  // ---------------------------------------------------------------------------
  a_cause_set_by_event :
  assert property (@(posedge clk) disable iff (!rst_n) irq_set != '0 |=> (irq_status & $past(
      irq_set
  )) == $past(
      irq_set
  ));

  a_cause_cleared_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (irq_status & ~irq_clear & ~irq_set) == irq_status |=> ($past(
      irq_status
  ) & ~irq_status) == '0);

  a_irq_follows_causes :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_running_q |-> irq == |(irq_status & irq_enable));

endmodule
