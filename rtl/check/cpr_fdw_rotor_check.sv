// =============================================================================
// cpr_fdw_rotor_check.sv : assertions bound to cpr_fdw_rotor
// =============================================================================

module cpr_fdw_rotor_check
  import cpr_fdw_pkg::*;
#(
    parameter int ROTOR_LATENCY = 6
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      phase_valid,
    input gain_t                                     phase_gain,
    input logic    [                ROTOR_LATENCY:1] stage_valid,
    input logic                                      push,
    input weight_t                                   push_weight,
    input logic                                      weight_valid,
    input logic                                      weight_ready,
    input weight_t                                   weight,
    input logic    [$clog2(WEIGHT_FIFO_DEPTH+1)-1:0] count
);

  localparam int HISTORY = ROTOR_LATENCY + 1;
  localparam int STAGE_COUNT_BITS = $clog2(ROTOR_LATENCY + 1);
  // Largest weight part, the top gain times the unit limit, rounded
  localparam longint GAIN_MAX = (64'd1 << GAIN_BITS) - 1;
  localparam weight_part_t WEIGHT_LIMIT = weight_part_t'(
      (GAIN_MAX * UNIT_MAX + (64'd1 << (GAIN_BITS - 1))) >> GAIN_BITS
  );

  int unsigned cycles_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < HISTORY) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fixed latency, one weight per phase
  // ---------------------------------------------------------------------------
  a_push_follows :
  assert property (@(posedge clk) disable iff (!rst_n) phase_valid |-> ##ROTOR_LATENCY push);

  a_push_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> cycles_since_reset >= ROTOR_LATENCY && $past(
      phase_valid, ROTOR_LATENCY
  ));

  // ---------------------------------------------------------------------------
  // Weight FIFO
  // ---------------------------------------------------------------------------
  // Weights in the pipeline and in the FIFO belong to beats of the data FIFO,
  // which has the same depth, so together they never pass it.
  logic [STAGE_COUNT_BITS-1:0] in_pipeline;

  assign in_pipeline = STAGE_COUNT_BITS'($countones(stage_valid));

  a_weights_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) + 32'(in_pipeline) <= WEIGHT_FIFO_DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && !(weight_valid && weight_ready) |-> 32'(count) < WEIGHT_FIFO_DEPTH);

  a_weight_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      weight_valid && !weight_ready |=> weight_valid && $stable(
      weight
  ));

  // ---------------------------------------------------------------------------
  // Weight values
  // ---------------------------------------------------------------------------
  a_weight_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> push_weight.re >= -WEIGHT_LIMIT && push_weight.re <= WEIGHT_LIMIT
      && push_weight.im >= -WEIGHT_LIMIT && push_weight.im <= WEIGHT_LIMIT);

  a_zero_gain :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_valid && phase_gain == '0 |-> ##ROTOR_LATENCY push_weight == '0);

endmodule
