// =============================================================================
// cpr_fdw_lane.sv : one complex sample times its weight
// =============================================================================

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

  localparam int PRODUCT_BITS = SAMPLE_BITS + WEIGHT_BITS + 1;
  localparam int RESULT_MAX = (1 << (SAMPLE_BITS - 1)) - 1;
  localparam int RESULT_MIN = -(1 << (SAMPLE_BITS - 1));

  typedef logic signed [SAMPLE_BITS-1:0] part_t;
  typedef logic signed [PRODUCT_BITS-1:0] product_t;

  localparam product_t PRODUCT_MAX = product_t'(RESULT_MAX);
  localparam product_t PRODUCT_MIN = product_t'(RESULT_MIN);

  part_t sample_real;
  part_t sample_imag;

  assign sample_real = part_t'(sample[SAMPLE_BITS-1:0]);
  assign sample_imag = part_t'(sample[2*SAMPLE_BITS-1:SAMPLE_BITS]);

  // ---------------------------------------------------------------------------
  // Complex product
  // ---------------------------------------------------------------------------
  product_t real_q;
  product_t imag_q;

  always_ff @(posedge clk) begin
    if (load_product) begin
      real_q <= sample_real * weight.re - sample_imag * weight.im;
      imag_q <= sample_real * weight.im + sample_imag * weight.re;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding half to even
  // ---------------------------------------------------------------------------
  // Adding 2^(s-1) - 1 and the bit of weight 2^s before the floor shift
  // rounds ties towards the even quotient. Both masks are zero for s = 0.
  product_t real_rounded_q;
  product_t imag_rounded_q;
  logic     real_odd;
  logic     imag_odd;

  assign real_odd = |(real_q[ROUND_BITS-1:0] & round_select);
  assign imag_odd = |(imag_q[ROUND_BITS-1:0] & round_select);

  always_ff @(posedge clk) begin
    if (load_round) begin
      real_rounded_q <= real_q + product_t'(round_mask) + product_t'(real_odd);
      imag_rounded_q <= imag_q + product_t'(round_mask) + product_t'(imag_odd);
    end
  end

  // ---------------------------------------------------------------------------
  // Shift and saturation
  // ---------------------------------------------------------------------------
  product_t real_shifted;
  product_t imag_shifted;
  logic     real_high;
  logic     real_low;
  logic     imag_high;
  logic     imag_low;
  part_t    real_result;
  part_t    imag_result;

  assign real_shifted = real_rounded_q >>> shift;
  assign imag_shifted = imag_rounded_q >>> shift;
  assign real_high = real_shifted > PRODUCT_MAX;
  assign real_low = real_shifted < PRODUCT_MIN;
  assign imag_high = imag_shifted > PRODUCT_MAX;
  assign imag_low = imag_shifted < PRODUCT_MIN;
  assign real_result  = real_high ? part_t'(RESULT_MAX) : real_low ? part_t'(RESULT_MIN)
                      : part_t'(real_shifted);
  assign imag_result  = imag_high ? part_t'(RESULT_MAX) : imag_low ? part_t'(RESULT_MIN)
                      : part_t'(imag_shifted);
  assign saturating = real_high || real_low || imag_high || imag_low;

  always_ff @(posedge clk) begin
    if (load_result) begin
      result <= {imag_result, real_result};
    end
  end

endmodule
