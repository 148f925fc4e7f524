// =============================================================================
// cpr_fdw_phase.sv : delay, sky frequency and phase per beat
// =============================================================================

module cpr_fdw_phase
  import cpr_fdw_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the channel step is used here
    input  config_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           cpr_fdw_beat_if.sink    beat,
           cpr_fdw_model_if.phase  model,
           cpr_fdw_phase_if.source phase,
    output logic                   range_error
);

  // Descriptor in cycle 0, phase out in cycle PHASE_LATENCY
  localparam int PHASE_LATENCY = 7;
  localparam int RANGE_STAGE = 5;
  localparam int RATE_PRODUCT_BITS = 2 * RATE_BITS;
  localparam int DELAY_TERM_BITS = RATE_PRODUCT_BITS - RATE_FRACTION_BITS;
  localparam int DELAY_WIDE_BITS = DELAY_TERM_BITS + 1;
  localparam int TURN_PRODUCT_BITS = SKY_FREQUENCY_BITS + DELAY_BITS;
  localparam int TURN_SHIFT = PRODUCT_TURN_BITS - PHASE_BITS;

  localparam delay_t DELAY_MAX = {1'b0, {(DELAY_BITS - 1) {1'b1}}};
  localparam delay_t DELAY_MIN = {1'b1, {(DELAY_BITS - 1) {1'b0}}};

  if (MODEL_LATENCY != 2) begin : g_model_latency
    $error("cpr_fdw_phase: stage 3 takes the model entry two cycles after its read");
  end

  typedef logic signed [SEQ_BITS-1:0] seq_delta_t;
  typedef logic signed [RATE_PRODUCT_BITS-1:0] rate_product_t;
  typedef logic signed [DELAY_WIDE_BITS-1:0] delay_wide_t;
  typedef logic signed [TURN_PRODUCT_BITS-1:0] turn_product_t;

  // ---------------------------------------------------------------------------
  // Model reads and packet release
  // ---------------------------------------------------------------------------
  assign model.read_valid   = beat.valid && beat.new_antenna;
  assign model.read_copy    = beat.copy;
  assign model.read_antenna = beat.antenna;
  assign model.done         = beat.valid && beat.last;
  assign model.done_copy    = beat.copy;

  // ---------------------------------------------------------------------------
  // Beat flags along the pipeline
  // ---------------------------------------------------------------------------
  // Index k holds the beat that entered k cycles ago.
  logic [  PHASE_LATENCY:1] valid_q;
  logic [PHASE_LATENCY-1:1] new_antenna_q;
  logic [    RANGE_STAGE:1] first_q;
  logic [    RANGE_STAGE:1] last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q       <= '0;
      new_antenna_q <= '0;
      first_q       <= '0;
      last_q        <= '0;
    end else begin
      valid_q       <= {valid_q[PHASE_LATENCY-1:1], beat.valid};
      new_antenna_q <= {new_antenna_q[PHASE_LATENCY-2:1], beat.valid && beat.new_antenna};
      first_q       <= {first_q[RANGE_STAGE-1:1], beat.valid && beat.first};
      last_q        <= {last_q[RANGE_STAGE-1:1], beat.valid && beat.last};
    end
  end

  // The entry comes exactly MODEL_LATENCY cycles after its read, so its valid
  // flag is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  logic entry_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry_valid = model.entry_valid;

  // ---------------------------------------------------------------------------
  // Stage 1: sky frequency f = F0 + c DF
  // ---------------------------------------------------------------------------
  sky_frequency_t frequency_1_q;
  seq_t           seq_1_q;

  always_ff @(posedge clk) begin
    if (beat.valid) begin
      frequency_1_q <= $signed({2'b00, beat.frequency}) +
          $signed({1'b0, beat.channel}) * cfg.channel_step;
    end
    if (beat.valid && beat.new_antenna) begin
      seq_1_q <= beat.seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: wait for the model entry
  // ---------------------------------------------------------------------------
  sky_frequency_t frequency_2_q;
  seq_t           seq_2_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      frequency_2_q <= frequency_1_q;
    end
    if (new_antenna_q[1]) begin
      seq_2_q <= seq_1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: delta = n - n0
  // ---------------------------------------------------------------------------
  // From here on the model fields load only on the first beat of an antenna
  // and are held for its other beats.
  sky_frequency_t frequency_3_q;
  seq_delta_t     delta_3_q;
  delay_t         delay_3_q;
  rate_t          rate_3_q;
  phase_t         theta_3_q;
  gain_t          gain_3_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      frequency_3_q <= frequency_2_q;
    end
    if (new_antenna_q[2]) begin
      delta_3_q <= seq_diff(seq_2_q, model.entry.reference_seq);
      delay_3_q <= model.entry.delay;
      rate_3_q  <= model.entry.rate;
      theta_3_q <= model.entry.phase;
      gain_3_q  <= model.entry.gain;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: tau1 delta, 32 x 32
  // ---------------------------------------------------------------------------
  sky_frequency_t frequency_4_q;
  rate_product_t  drift_4_q;
  delay_t         delay_4_q;
  phase_t         theta_4_q;
  gain_t          gain_4_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      frequency_4_q <= frequency_3_q;
    end
    if (new_antenna_q[3]) begin
      drift_4_q <= rate_3_q * delta_3_q;
      delay_4_q <= delay_3_q;
      theta_4_q <= theta_3_q;
      gain_4_q  <= gain_3_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: tau = floor(S / 2^8) with saturation
  // ---------------------------------------------------------------------------
  // tau0 2^8 is a whole multiple of 2^8, so floor(S / 2^8) is tau0 plus the
  // floor of the drift alone, which needs a narrower adder.
  delay_wide_t    delay_sum;
  logic           delay_high;
  logic           delay_low;

  sky_frequency_t frequency_5_q;
  delay_t         delay_5_q;
  logic           range_5_q;
  phase_t         theta_5_q;
  gain_t          gain_5_q;

  assign delay_sum  = delay_wide_t'(delay_4_q) + delay_wide_t'(drift_4_q >>> RATE_FRACTION_BITS);
  assign delay_high = delay_sum > delay_wide_t'(DELAY_MAX);
  assign delay_low  = delay_sum < delay_wide_t'(DELAY_MIN);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      frequency_5_q <= frequency_4_q;
    end
    if (new_antenna_q[4]) begin
      delay_5_q <= delay_high ? DELAY_MAX : delay_low ? DELAY_MIN : delay_t'(delay_sum);
      range_5_q <= delay_high || delay_low;
      theta_5_q <= theta_4_q;
      gain_5_q  <= gain_4_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Range error, once per packet
  // ---------------------------------------------------------------------------
  logic packet_range_q;
  logic packet_range;

  assign packet_range = (packet_range_q && !first_q[RANGE_STAGE]) || range_5_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_range_q <= 1'b0;
      range_error    <= 1'b0;
    end else begin
      if (valid_q[RANGE_STAGE]) begin
        packet_range_q <= packet_range && !last_q[RANGE_STAGE];
      end
      range_error <= last_q[RANGE_STAGE] && packet_range;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: f tau, 42 x 44, bits 61:30 kept
  // ---------------------------------------------------------------------------
  // Bits above 61 wrap away and bits below 30 are floored, so only the middle
  // of the product is stored. Synthesis drops the columns above bit 61.
  /* verilator lint_off UNUSEDSIGNAL */
  turn_product_t turn_product;
  /* verilator lint_on UNUSEDSIGNAL */
  phase_t        turn_6_q;
  phase_t        theta_6_q;
  gain_t         gain_6_q;

  assign turn_product = frequency_5_q * delay_5_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      turn_6_q <= turn_product[TURN_SHIFT+:PHASE_BITS];
    end
    if (new_antenna_q[5]) begin
      theta_6_q <= theta_5_q;
      gain_6_q  <= gain_5_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: phi = theta + turns, modulo 2^32
  // ---------------------------------------------------------------------------
  phase_t phase_7_q;
  gain_t  gain_7_q;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      phase_7_q <= theta_6_q + turn_6_q;
    end
    if (new_antenna_q[6]) begin
      gain_7_q <= gain_6_q;
    end
  end

  assign phase.valid = valid_q[PHASE_LATENCY];
  assign phase.phase = phase_7_q;
  assign phase.gain  = gain_7_q;

endmodule
