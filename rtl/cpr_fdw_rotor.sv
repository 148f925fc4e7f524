// =============================================================================
// cpr_fdw_rotor.sv : phase to weight and the weight FIFO
// =============================================================================

module cpr_fdw_rotor
  import cpr_fdw_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          cpr_fdw_phase_if.sink    phase,
          cpr_fdw_weight_if.source weight
);

  // Phase in cycle 0, weight FIFO push in cycle ROTOR_LATENCY
  localparam int ROTOR_LATENCY = 6;
  localparam int QUARTER_ENTRY_BITS = UNIT_SCALE_BITS + 1;
  localparam int QUARTER_ADDRESS_BITS = QUARTER_INDEX_BITS + 1;
  localparam int STEP_PRODUCT_BITS = QUARTER_RESIDUAL_BITS + STEP_ANGLE_BITS;
  localparam int CORRECTION_PRODUCT_BITS = QUARTER_ENTRY_BITS + STEP_ANGLE_BITS;
  localparam int CORRECTION_BITS = CORRECTION_PRODUCT_BITS - CORRECTION_SHIFT;
  localparam int RAW_UNIT_BITS = UNIT_BITS + 1;
  localparam int GAIN_PRODUCT_BITS = GAIN_BITS + 1 + UNIT_BITS;
  localparam int GAIN_SHIFT = GAIN_BITS;
  localparam int COUNT_BITS = $clog2(WEIGHT_FIFO_DEPTH + 1);

  localparam logic [QUARTER_ADDRESS_BITS-1:0] QUARTER_TOP = 1 << QUARTER_INDEX_BITS;
  localparam logic [STEP_ANGLE_BITS-1:0] TWO_PI = STEP_ANGLE_BITS'(TWO_PI_SCALED);

  typedef logic [1:0] quadrant_t;
  typedef logic [QUARTER_INDEX_BITS-1:0] quarter_index_t;
  typedef logic [QUARTER_RESIDUAL_BITS-1:0] residual_t;
  typedef logic [QUARTER_ENTRY_BITS-1:0] quarter_entry_t;
  typedef logic [STEP_ANGLE_BITS-1:0] step_angle_t;
  typedef logic [STEP_PRODUCT_BITS-1:0] step_product_t;
  typedef logic [CORRECTION_PRODUCT_BITS-1:0] correction_product_t;
  typedef logic signed [RAW_UNIT_BITS-1:0] raw_unit_t;
  typedef logic signed [UNIT_BITS-1:0] unit_t;
  typedef logic signed [GAIN_PRODUCT_BITS-1:0] gain_product_t;

  localparam raw_unit_t RAW_UNIT_MAX = raw_unit_t'(UNIT_MAX);
  localparam raw_unit_t RAW_UNIT_MIN = -raw_unit_t'(UNIT_MAX);

  logic [ROTOR_LATENCY:1] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ROTOR_LATENCY-1:1], phase.valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: table reads and the step angle rho
  // ---------------------------------------------------------------------------
  quadrant_t      quadrant;
  quarter_index_t quarter_index;
  residual_t      residual;
  /* verilator lint_off UNUSEDSIGNAL */  // rho is the floor of the product
  step_product_t  step_product;
  /* verilator lint_on UNUSEDSIGNAL */
  quarter_entry_t sine_entry;
  quarter_entry_t cosine_entry;

  assign {quadrant, quarter_index, residual} = phase.phase;
  assign step_product = residual * TWO_PI;

  cpr_fdw_quarter_table u_quarter_table (
      .index_a({1'b0, quarter_index}),
      .value_a(sine_entry),
      .index_b(QUARTER_TOP - QUARTER_ADDRESS_BITS'(quarter_index)),
      .value_b(cosine_entry)
  );

  quadrant_t      quadrant_1_q;
  step_angle_t    step_1_q;
  quarter_entry_t sine_1_q;
  quarter_entry_t cosine_1_q;
  gain_t          gain_1_q;

  always_ff @(posedge clk) begin
    if (phase.valid) begin
      quadrant_1_q <= quadrant;
      step_1_q     <= step_product[STEP_ANGLE_SHIFT+:STEP_ANGLE_BITS];
      sine_1_q     <= sine_entry;
      cosine_1_q   <= cosine_entry;
      gain_1_q     <= phase.gain;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: correction products c0 rho and s0 rho
  // ---------------------------------------------------------------------------
  quadrant_t           quadrant_2_q;
  quarter_entry_t      sine_2_q;
  quarter_entry_t      cosine_2_q;
  correction_product_t sine_step_2_q;
  correction_product_t cosine_step_2_q;
  gain_t               gain_2_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      quadrant_2_q    <= quadrant_1_q;
      sine_2_q        <= sine_1_q;
      cosine_2_q      <= cosine_1_q;
      sine_step_2_q   <= sine_1_q * step_1_q;
      cosine_step_2_q <= cosine_1_q * step_1_q;
      gain_2_q        <= gain_1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: first-order correction, rounded at bit 27
  // ---------------------------------------------------------------------------
  // floor((x + 2^27) / 2^28) is bits 36:28 plus bit 27 as a carry in.
  raw_unit_t sine_step;
  raw_unit_t cosine_step;

  assign cosine_step = raw_unit_t'(cosine_step_2_q[CORRECTION_SHIFT+:CORRECTION_BITS])
      + raw_unit_t'(cosine_step_2_q[CORRECTION_SHIFT-1]);
  assign sine_step = raw_unit_t'(sine_step_2_q[CORRECTION_SHIFT+:CORRECTION_BITS])
      + raw_unit_t'(sine_step_2_q[CORRECTION_SHIFT-1]);

  quadrant_t quadrant_3_q;
  raw_unit_t sine_3_q;
  raw_unit_t cosine_3_q;
  gain_t     gain_3_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      quadrant_3_q <= quadrant_2_q;
      sine_3_q     <= raw_unit_t'(sine_2_q) + cosine_step;
      cosine_3_q   <= raw_unit_t'(cosine_2_q) - sine_step;
      gain_3_q     <= gain_2_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: limit and quadrant
  // ---------------------------------------------------------------------------
  // The range is symmetric, so limiting before the negation is exact. The
  // sine leaves negated, as the weight needs -g su.
  function automatic unit_t limit(input raw_unit_t value);
    if (value > RAW_UNIT_MAX) begin
      return unit_t'(RAW_UNIT_MAX);
    end else if (value < RAW_UNIT_MIN) begin
      return unit_t'(RAW_UNIT_MIN);
    end
    return unit_t'(value);
  endfunction

  unit_t sine_limited;
  unit_t cosine_limited;
  unit_t cosine_unit;
  unit_t sine_negated;

  assign sine_limited   = limit(sine_3_q);
  assign cosine_limited = limit(cosine_3_q);

  always_comb begin
    case (quadrant_3_q)
      2'd0: begin
        cosine_unit  = cosine_limited;
        sine_negated = -sine_limited;
      end
      2'd1: begin
        cosine_unit  = -sine_limited;
        sine_negated = -cosine_limited;
      end
      2'd2: begin
        cosine_unit  = -cosine_limited;
        sine_negated = sine_limited;
      end
      default: begin
        cosine_unit  = sine_limited;
        sine_negated = cosine_limited;
      end
    endcase
  end

  unit_t cosine_4_q;
  unit_t sine_4_q;
  gain_t gain_4_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      cosine_4_q <= cosine_unit;
      sine_4_q   <= sine_negated;
      gain_4_q   <= gain_3_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: gain products, 16 x 18
  // ---------------------------------------------------------------------------
  gain_product_t real_5_q;
  gain_product_t imag_5_q;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      real_5_q <= $signed({1'b0, gain_4_q}) * cosine_4_q;
      imag_5_q <= $signed({1'b0, gain_4_q}) * sine_4_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: weight rounded at bit 15
  // ---------------------------------------------------------------------------
  weight_t weight_6_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      weight_6_q.re <= weight_part_t'(real_5_q >>> GAIN_SHIFT)
          + weight_part_t'(real_5_q[GAIN_SHIFT-1]);
      weight_6_q.im <= weight_part_t'(imag_5_q >>> GAIN_SHIFT)
          + weight_part_t'(imag_5_q[GAIN_SHIFT-1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Weight FIFO
  // ---------------------------------------------------------------------------
  logic                  weight_push;
  logic                  weight_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  logic [COUNT_BITS-1:0] weight_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign weight_push = valid_q[ROTOR_LATENCY];
  assign weight_pop  = weight.valid && weight.ready;

  cpr_fdw_fifo #(
      .WIDTH($bits(weight_t)),
      .DEPTH(WEIGHT_FIFO_DEPTH)
  ) u_weight_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (weight_push),
      .push_data(weight_6_q),
      .pop      (weight_pop),
      .pop_valid(weight.valid),
      .pop_data (weight.weight),
      .count    (weight_count)
  );

endmodule
