// =============================================================================
// cpr_dd_search_boxcar.sv : boxcar sums, width scaling and best width
// =============================================================================

module cpr_dd_search_boxcar
  import cpr_dd_pkg::*;
#(
    parameter int SUM_BITS = 24,
    parameter int WIDTHS   = 6
) (
    input logic clk,

    input logic                                          sum_load,
    input logic signed [     SUM_BITS-1:0]               read_sum,
    input logic                                          piece_load,
    input logic        [2**(WIDTHS-1)-2:0][SUM_BITS-1:0] history,
    input logic        [       WIDTHS-2:0]               depth,

    input logic                      boxcar_load,
    input logic   [(WIDTHS+1)/2-1:0] scale_round,
    input scale_t [      WIDTHS-1:0] scales,

    output logic signed [       SUM_BITS-1:0] sum,
    output figure_t                           best_figure,
    output logic signed [SUM_BITS+WIDTHS-2:0] best_boxcar,
    output width_code_t                       best_code
);

  localparam int BOXCAR_BITS = SUM_BITS + WIDTHS - 1;
  localparam int ROUNDS = (WIDTHS + 1) / 2;
  localparam int CHUNKS = WIDTHS - 1;
  localparam int PIECE_TERMS = 8;
  localparam int PIECES = (2 ** (CHUNKS - 1) + PIECE_TERMS - 1) / PIECE_TERMS;
  localparam int PRODUCT_BITS = BOXCAR_BITS + SCALE_BITS + 1;
  localparam int SCALED_BITS = PRODUCT_BITS - SCALE_SHIFT;
  localparam int FIGURE_MAX = 2 ** (FIGURE_BITS - 1) - 1;
  localparam int FIGURE_MIN = -(2 ** (FIGURE_BITS - 1));

  typedef logic signed [BOXCAR_BITS-1:0] boxcar_t;
  typedef logic signed [PRODUCT_BITS-1:0] product_t;
  typedef logic signed [SCALED_BITS-1:0] scaled_t;

  if (WIDTHS < 2 || WIDTHS > WIDTHS_FULL) begin : g_bad_widths
    $error("cpr_dd_search_boxcar: WIDTHS must lie in 2..%0d", WIDTHS_FULL);
  end

  function automatic figure_t saturate(input scaled_t value);
    if (value > scaled_t'(FIGURE_MAX)) begin
      return figure_t'(FIGURE_MAX);
    end else if (value < scaled_t'(FIGURE_MIN)) begin
      return figure_t'(FIGURE_MIN);
    end
    return figure_t'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // History pieces
  // ---------------------------------------------------------------------------
  // Chunk k holds h(2^k) .. h(2^(k+1)-1). Chunks are cut into pieces of at
  // most eight terms, so the adder trees behind the RAM output stay short.
  logic signed [SUM_BITS-1:0] sum_q;
  boxcar_t                    piece_sum[CHUNKS][PIECES];
  boxcar_t                    piece_q  [CHUNKS][PIECES];

  always_comb begin
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      for (int piece = 0; piece < PIECES; piece++) begin
        piece_sum[chunk][piece] = '0;
        for (int term = 0; term < PIECE_TERMS; term++) begin
          if (piece * PIECE_TERMS + term < 2 ** chunk) begin
            piece_sum[chunk][piece] = piece_sum[chunk][piece] + boxcar_t'(signed'(
                history[2**chunk-1+piece*PIECE_TERMS+term]));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_load) begin
      sum_q <= read_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (piece_load) begin
      piece_q <= piece_sum;
    end
  end

  assign sum = sum_q;

  // ---------------------------------------------------------------------------
  // Boxcar sums
  // ---------------------------------------------------------------------------
  boxcar_t boxcar_sum[WIDTHS];
  boxcar_t boxcar_q  [WIDTHS];

  always_comb begin
    for (int width = 0; width < WIDTHS; width++) begin
      boxcar_sum[width] = boxcar_t'(sum_q);
      for (int chunk = 0; chunk < width; chunk++) begin
        for (int piece = 0; piece < PIECES; piece++) begin
          boxcar_sum[width] = boxcar_sum[width] + piece_q[chunk][piece];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (boxcar_load) begin
      boxcar_q <= boxcar_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Scaling
  // ---------------------------------------------------------------------------
  // Two multipliers take widths 2r and 2r + 1 in round r.
  boxcar_t               operand     [2];
  scale_t                factor      [2];
  logic                  operand_used[2];
  product_t              product     [2];
  figure_t               figure_q    [2];
  logic     [ROUNDS-1:0] fold_round;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      operand[lane]      = '0;
      factor[lane]       = '0;
      operand_used[lane] = 1'b0;
      for (int round = 0; round < ROUNDS; round++) begin
        if (scale_round[round] && 2 * round + lane < WIDTHS) begin
          operand[lane]      = boxcar_q[2*round+lane];
          factor[lane]       = scales[2*round+lane];
          operand_used[lane] = 1'b1;
        end
      end
      product[lane] = product_t'(operand[lane]) * product_t'({1'b0, factor[lane]});
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (operand_used[lane]) begin
        figure_q[lane] <= saturate(scaled_t'(product[lane] >>> SCALE_SHIFT));
      end
    end
  end

  always_ff @(posedge clk) begin
    fold_round <= scale_round;
  end

  // ---------------------------------------------------------------------------
  // Best width
  // ---------------------------------------------------------------------------
  // Widths are folded in ascending order with a strict compare, so the
  // smallest width wins a tie. Width 2^i needs a depth of at least 2^i - 1.
  figure_t     fold_figure;
  width_code_t fold_code;
  figure_t     best_figure_q;
  width_code_t best_code_q;

  always_comb begin
    fold_figure = best_figure_q;
    fold_code   = best_code_q;
    for (int round = 0; round < ROUNDS; round++) begin
      if (fold_round[round]) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (2 * round + lane < WIDTHS) begin
            if (round == 0 && lane == 0) begin
              fold_figure = figure_q[lane];
              fold_code   = '0;
            end else if (32'(depth) >= 2 ** (2 * round + lane) - 1
                && figure_q[lane] > fold_figure) begin
              fold_figure = figure_q[lane];
              fold_code   = width_code_t'(2 * round + lane);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|fold_round) begin
      best_figure_q <= fold_figure;
      best_code_q   <= fold_code;
    end
  end

  assign best_figure = best_figure_q;
  assign best_code   = best_code_q;

  always_comb begin
    best_boxcar = boxcar_q[0];
    for (int width = 1; width < WIDTHS; width++) begin
      if (best_code_q == width_code_t'(width)) begin
        best_boxcar = boxcar_q[width];
      end
    end
  end

endmodule
