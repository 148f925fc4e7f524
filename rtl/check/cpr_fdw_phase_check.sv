// =============================================================================
// cpr_fdw_phase_check.sv : assertions bound to cpr_fdw_phase
// =============================================================================

module cpr_fdw_phase_check
  import cpr_fdw_pkg::*;
#(
    parameter int PHASE_LATENCY = 7,
    parameter int RANGE_LATENCY = 6
) (
    input logic clk,
    input logic rst_n,
    input logic beat_valid,
    input logic beat_first,
    input logic beat_last,
    input logic beat_new_antenna,
    input logic beat_copy,
    input logic read_valid,
    input logic entry_valid,
    input logic phase_valid,
    input logic range_error
);

  localparam int HISTORY = PHASE_LATENCY + 1;

  // Cycles since reset, so that $past never looks across a reset
  int unsigned cycles_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < HISTORY) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor framing
  // ---------------------------------------------------------------------------
  logic packet_open;
  logic packet_copy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
      packet_copy <= 1'b0;
    end else if (beat_valid) begin
      packet_open <= !beat_last;
      if (beat_first) begin
        packet_copy <= beat_copy;
      end
    end
  end

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_first == !packet_open);

  a_first_new_antenna :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_first |-> beat_new_antenna);

  a_copy_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_first |-> beat_copy == packet_copy);

  // ---------------------------------------------------------------------------
  // Model reads
  // ---------------------------------------------------------------------------
  a_entry_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> ##MODEL_LATENCY entry_valid);

  a_entry_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid && cycles_since_reset >= MODEL_LATENCY |-> $past(
      read_valid, MODEL_LATENCY
  ));

  // ---------------------------------------------------------------------------
  // Fixed latency, one phase per descriptor
  // ---------------------------------------------------------------------------
  a_phase_follows :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> ##PHASE_LATENCY phase_valid);

  a_phase_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_valid |-> cycles_since_reset >= PHASE_LATENCY && $past(
      beat_valid, PHASE_LATENCY
  ));

  // ---------------------------------------------------------------------------
  // Range error, at most once per packet and on its last beat
  // ---------------------------------------------------------------------------
  a_range_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      range_error |-> cycles_since_reset >= RANGE_LATENCY && $past(
      beat_valid && beat_last, RANGE_LATENCY
  ));

endmodule
