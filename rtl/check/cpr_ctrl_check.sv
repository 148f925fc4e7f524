// =============================================================================
// cpr_ctrl_check.sv : assertions bound to cpr_ctrl
// =============================================================================

module cpr_ctrl_check
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS = 4
) (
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
    input logic                        register_access,
    input logic    [   IRQ_CAUSES-1:0] irq_status,
    input logic    [   IRQ_CAUSES-1:0] irq_enable,
    input config_t                     cfg,
    input logic                        locked_open,
    input logic                        commit_valid,
    input logic                        commit_accepted,
    input logic                        commit_refused,
    input logic                        flush_valid,
    input logic                        flush_ack,
    input logic                        access_valid,
    input logic                        access_done,
    input logic                        counter_clear,
    input logic    [              3:0] counter_index,
    input logic    [             31:0] count          [COUNTERS]
);

  localparam logic [PORTS_MAX-1:0] PORT_MASK = PORTS_MAX'((1 << NUM_PORTS) - 1);

  // The stall limit has no range
  logic unused_fields;
  assign unused_fields = ^cfg.stall_limit;

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && !irq && (prdata == '0));

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_registers_without_wait :
  assert property (@(posedge clk) disable iff (!rst_n) register_access |-> pready);

  a_ready_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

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
      psel
  ) || !$past(
      rst_n
  ));

  // ---------------------------------------------------------------------------
  // Commands and table accesses
  // ---------------------------------------------------------------------------
  logic command_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_outstanding <= 1'b0;
    end else if (commit_valid || flush_valid) begin
      command_outstanding <= 1'b1;
    end else if (commit_accepted || commit_refused || flush_ack) begin
      command_outstanding <= 1'b0;
    end
  end

  a_one_command_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid || flush_valid |-> !command_outstanding && !(commit_valid && flush_valid));

  a_command_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid || flush_valid |=> !commit_valid && !flush_valid);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && !access_done |=> access_valid);

  // ---------------------------------------------------------------------------
  // Counters and interrupt
  // ---------------------------------------------------------------------------
  // The previous value is kept in a flop because the simulators disagree on
  // $past of an array element inside a generate loop.
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    logic [31:0] previous_q;
    logic        cleared_q;

    always_ff @(posedge clk) begin
      previous_q <= count[counter];
      cleared_q  <= counter_clear && (counter_index == 4'(counter));
    end

    a_counter_never_falls :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !cleared_q |-> count[counter] >= previous_q);
  end

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  a_locked_while_attached :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      locked_open
  ) |-> $stable(
      cfg.size_code
  ) && $stable(
      cfg.version
  ) && $stable(
      cfg.tick_prescaler
  ) && $stable(
      cfg.due_lag
  ));

  a_config_ranges :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg.size_code != SIZE_NONE) && (cfg.tick_prescaler != '0)
      && (cfg.due_lag >= 5'd1) && (cfg.due_lag <= 5'(LAG_MAX))
      && (cfg.jump_limit >= 5'd1) && (cfg.jump_limit <= cfg.due_lag)
      && (cfg.timeout >= 10'd1) && (cfg.timeout <= 10'(TIMEOUT_MAX))
      && (cfg.admission_bound >= 16'(ADMIT_MIN))
      && (cfg.stream_cap >= 9'd1) && (cfg.stream_cap <= 9'd256)
      && (cfg.output_cap >= 9'd1) && (cfg.output_cap <= 9'd256)
      && ((cfg.output_enable & ~PORT_MASK) == '0));

endmodule
