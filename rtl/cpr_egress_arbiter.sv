// =============================================================================
// cpr_egress_arbiter.sv : round-robin pick of a releasable stream
// =============================================================================

module cpr_egress_arbiter
  import cpr_pkg::*;
#(
  parameter int NUM_STREAMS = 64
) (
  input  logic                   clk,
  input  logic                   rst_n,

  input  logic [NUM_STREAMS-1:0] releasable,
  input  logic                   pick_enable,
  output logic                   pick,

  output logic                   req_valid,
  output stream_t                req_stream,
  input  logic                   req_ready
);

  typedef logic [NUM_STREAMS-1:0] vector_t;

  vector_t above_last;
  vector_t candidates;
  vector_t winner;
  stream_t winner_index;

  // ---------------------------------------------------------------------------
  // Search
  // ---------------------------------------------------------------------------
  // The lowest set bit is isolated with a two's-complement add rather than a
  // loop, so synthesis builds a prefix tree and the 64-way search fits in one
  // cycle behind the registered releasable vector.
  always_comb begin
    if ((releasable & above_last) != '0) begin
      candidates = releasable & above_last;
    end else begin
      candidates = releasable;
    end
    winner = candidates & (~candidates + vector_t'(1));
  end

  always_comb begin
    winner_index = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (winner[stream]) begin
        winner_index = winner_index | stream_t'(stream);
      end
    end
  end

  assign pick = pick_enable && !req_valid && (releasable != '0);

  // ---------------------------------------------------------------------------
  // Request register and pointer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid  <= 1'b0;
      above_last <= '1;
    end else begin
      if (pick) begin
        req_valid  <= 1'b1;
        above_last <= ~(winner | (winner - vector_t'(1)));
      end else if (req_ready) begin
        req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      req_stream <= winner_index;
    end
  end

endmodule
