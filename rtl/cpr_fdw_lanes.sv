// =============================================================================
// cpr_fdw_lanes.sv : beat and weight join, eight weighted lanes
// =============================================================================

module cpr_fdw_lanes
  import cpr_fdw_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the shift is used here
    input  config_t                       cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           cpr_fdw_stream_if.sink         data,
           cpr_fdw_weight_if.sink         weight,
           cpr_fdw_stream_if.source       out,
    output logic                    [3:0] saturated,
    output logic                          idle
);

  // Beat taken in cycle 0, on the output register in cycle LANES_LATENCY
  localparam int LANES_LATENCY = 4;
  localparam int ROUND_BITS = 1 << SHIFT_BITS;
  localparam int LANE_BITS = 2 * SAMPLE_BITS;

  // A header beat goes through the multipliers with the weight 1 + 0j and no
  // shift, which returns its bits unchanged.
  localparam weight_t UNIT_WEIGHT = '{re: weight_part_t'(1), im: weight_part_t'(0)};

  // ---------------------------------------------------------------------------
  // Join and flow control
  // ---------------------------------------------------------------------------
  // The whole pipeline stalls while the output register is full and not
  // taken, so every stage keeps its beat and out stays stable.
  logic [LANES_LATENCY:1] valid_q;
  logic                   advance;
  logic                   joined;
  logic                   take;

  assign advance      = !valid_q[LANES_LATENCY] || out.ready;
  assign joined       = data.header || weight.valid;
  assign take         = advance && data.valid && joined;
  assign data.ready   = take;
  assign weight.ready = advance && data.valid && !data.header;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[LANES_LATENCY-1:1], take};
    end
  end

  assign idle = valid_q == '0;

  // ---------------------------------------------------------------------------
  // Stage 1: operands
  // ---------------------------------------------------------------------------
  beat_t   sample_1_q;
  weight_t weight_1_q;
  shift_t  shift_1_q;
  logic    header_1_q;
  logic    last_1_q;
  epoch_t  epoch_1_q;

  always_ff @(posedge clk) begin
    if (take) begin
      sample_1_q <= data.data;
      weight_1_q <= data.header ? UNIT_WEIGHT : weight.weight;
      shift_1_q  <= data.header ? shift_t'(0) : cfg.shift;
      header_1_q <= data.header;
      last_1_q   <= data.last;
    end
    if (take && data.header) begin
      epoch_1_q <= data.epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: products and rounding masks
  // ---------------------------------------------------------------------------
  logic                  load_2;
  logic [ROUND_BITS-1:0] round_mask;
  logic [ROUND_BITS-1:0] round_select;

  assign load_2 = advance && valid_q[1];

  always_comb begin
    round_mask   = '0;
    round_select = '0;
    if (shift_1_q != '0) begin
      round_mask   = (ROUND_BITS'(1) << (shift_1_q - 1'b1)) - 1'b1;
      round_select = ROUND_BITS'(1) << shift_1_q;
    end
  end

  logic   [ROUND_BITS-1:0] round_mask_2_q;
  logic   [ROUND_BITS-1:0] round_select_2_q;
  shift_t                  shift_2_q;
  logic                    header_2_q;
  logic                    last_2_q;
  epoch_t                  epoch_2_q;

  always_ff @(posedge clk) begin
    if (load_2) begin
      round_mask_2_q   <= round_mask;
      round_select_2_q <= round_select;
      shift_2_q        <= shift_1_q;
      header_2_q       <= header_1_q;
      last_2_q         <= last_1_q;
    end
    if (load_2 && header_1_q) begin
      epoch_2_q <= epoch_1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: rounding bias
  // ---------------------------------------------------------------------------
  logic   load_3;
  shift_t shift_3_q;
  logic   header_3_q;
  logic   last_3_q;
  epoch_t epoch_3_q;

  assign load_3 = advance && valid_q[2];

  always_ff @(posedge clk) begin
    if (load_3) begin
      shift_3_q  <= shift_2_q;
      header_3_q <= header_2_q;
      last_3_q   <= last_2_q;
    end
    if (load_3 && header_2_q) begin
      epoch_3_q <= epoch_2_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: shift, saturation and the output register
  // ---------------------------------------------------------------------------
  logic   load_4;
  logic   header_4_q;
  logic   last_4_q;
  epoch_t epoch_4_q;

  assign load_4 = advance && valid_q[3];

  always_ff @(posedge clk) begin
    if (load_4) begin
      header_4_q <= header_3_q;
      last_4_q   <= last_3_q;
    end
    if (load_4 && header_3_q) begin
      epoch_4_q <= epoch_3_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic  [LANES-1:0] saturating;
  beat_t             result;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cpr_fdw_lane #(
        .ROUND_BITS(ROUND_BITS)
    ) u_lane (
        .clk         (clk),
        .load_product(load_2),
        .load_round  (load_3),
        .load_result (load_4),
        .sample      (sample_1_q[LANE_BITS*lane+:LANE_BITS]),
        .weight      (weight_1_q),
        .round_mask  (round_mask_2_q),
        .round_select(round_select_2_q),
        .shift       (shift_3_q),
        .result      (result[LANE_BITS*lane+:LANE_BITS]),
        .saturating  (saturating[lane])
    );
  end

  assign out.valid  = valid_q[LANES_LATENCY];
  assign out.data   = result;
  assign out.header = header_4_q;
  assign out.last   = last_4_q;
  assign out.epoch  = epoch_4_q;

  // ---------------------------------------------------------------------------
  // Saturated samples
  // ---------------------------------------------------------------------------
  // Counted as a beat enters the output register, so a stalled beat counts
  // once.
  logic [3:0] saturated_count;

  always_comb begin
    saturated_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      saturated_count = saturated_count + 4'(saturating[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      saturated <= '0;
    end else begin
      saturated <= load_4 ? saturated_count : '0;
    end
  end

endmodule
