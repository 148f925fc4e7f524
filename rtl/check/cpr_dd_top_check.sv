// =============================================================================
// cpr_dd_top_check.sv : pin rules of the dedispersion engine
// =============================================================================

module cpr_dd_top_check
  import cpr_dd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic s_axis_tvalid,
    input logic s_axis_tready,

    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic [RECORD_BITS-1:0] m_axis_tdata,
    input logic                   m_axis_tlast,

    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic [APB_ADDR_BITS-1:0] address,
    input logic [              3:0] pstrb,
    input logic                     pready,
    input logic                     pslverr,
    input logic [             31:0] prdata,
    input logic                     irq,

    input logic              cleared,
    input logic [CAUSES-1:0] irq_status,
    input logic [CAUSES-1:0] irq_enable
);

  logic access;
  logic address_command;
  logic address_table_op;
  logic was_running_q;

  assign access = psel && penable;
  assign address_command = address == REG_COMMAND;
  assign address_table_op = address == REG_TABLE_OP;

  always_ff @(posedge clk) begin
    was_running_q <= rst_n;
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !s_axis_tready && !m_axis_tvalid && !pready && !pslverr && !irq);

  // ---------------------------------------------------------------------------
  // Input, never held back
  // ---------------------------------------------------------------------------
  a_ready_rule :
  assert property (@(posedge clk) s_axis_tready == (rst_n && was_running_q));

  // Kept for the waveform: tvalid needs no rule from the engine's side
  logic unused_input;
  assign unused_input = s_axis_tvalid;

  // ---------------------------------------------------------------------------
  // Candidate output
  // ---------------------------------------------------------------------------
  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ));

  a_output_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tlast);

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_ready_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access);

  a_data_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) prdata != '0 |-> pready && !pwrite);

  a_registers_without_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !(pwrite && (address_command || address_table_op)) |-> pready);

  a_command_without_wait_once_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && address_command && cleared |-> pready);

  a_strobe_refused_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && (address_command || address_table_op) && (pstrb != 4'hF)
      |-> pready && pslverr);

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_follows_causes :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_running_q |-> irq == |(irq_status & irq_enable));

endmodule
