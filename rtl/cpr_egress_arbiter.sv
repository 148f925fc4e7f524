// =============================================================================
// cpr_egress_arbiter.sv : round-robin pick of a releasable stream
// =============================================================================

module cpr_egress_arbiter
  import cpr_pkg::*;
#(
    parameter int NUM_STREAMS = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic [NUM_STREAMS-1:0] releasable,
    input  logic                   pick_enable,
    output logic                   pick,

    output logic    req_valid,
    output stream_t req_stream,
    input  logic    req_ready
);

  typedef logic [NUM_STREAMS-1:0] vector_t;
  typedef logic [STREAMS_MAX-1:0] search_t;

  typedef struct packed {
    logic    found;
    stream_t index;
  } search_result_t;

  // Lowest set bit as a balanced tree of (found, index) pairs. Each level
  // halves the node count and adds one index bit, so the search is six
  // two-way selects deep at 64 streams.
  function automatic search_result_t lowest_set(input search_t vector);
    logic           [STREAMS_MAX-1:0] found;
    stream_t                          index  [STREAMS_MAX];
    search_result_t                   result;
    int                               nodes;

    for (int node = 0; node < STREAMS_MAX; node++) begin
      found[node] = vector[node];
      index[node] = '0;
    end

    nodes = STREAMS_MAX;
    for (int level = 0; level < STREAM_BITS; level++) begin
      nodes = nodes / 2;
      for (int node = 0; node < nodes; node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1] | stream_t'(1 << level);
        found[node] = found[2*node] || found[2*node+1];
      end
    end

    result.found = found[0];
    result.index = index[0];
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Search
  // ---------------------------------------------------------------------------
  // Both candidate sets are searched side by side and the round-robin choice
  // is one select at the end, to keep the wide OR off the front of the search.
  vector_t        above_last;
  vector_t        above_candidates;
  search_result_t above_result;
  search_result_t any_result;
  stream_t        winner_index;
  vector_t        winner_above;

  assign above_candidates = releasable & above_last;
  assign above_result     = lowest_set(search_t'(above_candidates));
  assign any_result       = lowest_set(search_t'(releasable));
  assign winner_index     = above_result.found ? above_result.index : any_result.index;

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      winner_above[stream] = stream_t'(stream) > winner_index;
    end
  end

  assign pick = pick_enable && !req_valid && any_result.found;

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
        above_last <= winner_above;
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
