// =============================================================================
// cpr_fdw_lane_formal.sv : tag-passing lane for the engine proofs
// =============================================================================

// Stands in for cpr_fdw_lane in the engine proofs only, with the same stage
// loads. The unit weight of a header returns the sample unchanged, as the
// real lane does. Any other weight puts its low 16 bits of the real part in
// the upper half of the result and keeps the in-phase part of the sample in
// the lower half, so the output shows both the beat and the weight it met.
module cpr_fdw_lane
  import cpr_fdw_pkg::*;
#(
    parameter int ROUND_BITS = 1 << SHIFT_BITS
) (
    input  logic                        clk,
    input  logic                        load_product,
    input  logic                        load_round,
    input  logic                        load_result,
    input  logic    [2*SAMPLE_BITS-1:0] sample,
    input  weight_t                     weight,
    input  logic    [   ROUND_BITS-1:0] round_mask,
    input  logic    [   ROUND_BITS-1:0] round_select,
    input  shift_t                      shift,
    output logic    [2*SAMPLE_BITS-1:0] result,
    output logic                        saturating
);

  localparam weight_t UNIT_WEIGHT = '{re: weight_part_t'(1), im: weight_part_t'(0)};

  logic unused_inputs;
  assign unused_inputs = ^{round_mask, round_select, shift};

  logic [2*SAMPLE_BITS-1:0] product_q;
  logic [2*SAMPLE_BITS-1:0] rounded_q;

  always_ff @(posedge clk) begin
    if (load_product) begin
      product_q <= (weight == UNIT_WEIGHT) ? sample
                 : {weight.re[SAMPLE_BITS-1:0], sample[SAMPLE_BITS-1:0]};
    end
    if (load_round) begin
      rounded_q <= product_q;
    end
    if (load_result) begin
      result <= rounded_q;
    end
  end

  assign saturating = 1'b0;

endmodule
