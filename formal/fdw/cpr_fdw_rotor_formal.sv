// =============================================================================
// cpr_fdw_rotor_formal.sv : tag-carrying rotor for the engine proofs
// =============================================================================

// Stands in for cpr_fdw_rotor in the engine proofs only. The weight FIFO is
// that of the real unit, and each weight is pushed one cycle after its phase
// instead of six. It carries the gain of the model entry, which the proof
// harness fills with the copy and address of the read. The imaginary part is
// -1, so a tag never equals the unit weight of a header.
module cpr_fdw_rotor
  import cpr_fdw_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          cpr_fdw_phase_if.sink    phase,
          cpr_fdw_weight_if.source weight
);

  localparam int COUNT_BITS = $clog2(WEIGHT_FIFO_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Tag weight
  // ---------------------------------------------------------------------------
  logic    valid_q;
  weight_t tag_weight;
  phase_t  unused_phase;

  assign unused_phase = phase.phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= phase.valid;
    end
  end

  always_ff @(posedge clk) begin
    tag_weight.re <= weight_part_t'({2'b00, phase.gain});
    tag_weight.im <= '1;
  end

  // ---------------------------------------------------------------------------
  // Weight FIFO
  // ---------------------------------------------------------------------------
  logic                  weight_push;
  logic                  weight_pop;
  logic [COUNT_BITS-1:0] weight_count;

  assign weight_push = valid_q;
  assign weight_pop  = weight.valid && weight.ready;

  cpr_fdw_fifo #(
      .WIDTH($bits(weight_t)),
      .DEPTH(WEIGHT_FIFO_DEPTH)
  ) u_weight_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (weight_push),
      .push_data(tag_weight),
      .pop      (weight_pop),
      .pop_valid(weight.valid),
      .pop_data (weight.weight),
      .count    (weight_count)
  );

endmodule
