// =============================================================================
// cpr_stream_context.sv : stream contexts and their event step
// =============================================================================

module cpr_stream_context
  import cpr_pkg::*;
#(
    parameter int NUM_STREAMS = 64,
    parameter int WINDOW      = 16
) (
    input logic clk,
    input logic rst_n,

    input logic    event_commit,
    input logic    event_no_slot,
    input logic    event_release,
    input logic    event_flush,
    input stream_t event_stream,
    input seq_t    event_seq,
    input logic    event_stale,

    input logic                   armed,
    input seq_t                   boundary,
    input logic                   arm_pulse,
    input logic [NUM_STREAMS-1:0] active_attached,
    input logic [NUM_STREAMS-1:0] shadow_attached,

    input logic gexp_valid,
    input seq_t gexp_minus_lag,

    input  logic    query_valid,
    input  stream_t query_stream,
    input  seq_t    query_seq,
    output logic    query_late,
    output logic    query_duplicate,

    output commit_result_e commit_result,
    output logic           release_fill,
    output seq_t           release_seq,
    output logic           flush_refused,
    output logic           flush_done,

    output seq_t                      next_expected[NUM_STREAMS],
    output logic    [     WINDOW-1:0] held         [NUM_STREAMS],
    output logic    [     WINDOW-1:0] refused      [NUM_STREAMS],
    output logic    [NUM_STREAMS-1:0] head_held,
    output logic    [NUM_STREAMS-1:0] head_refused,
    output logic    [NUM_STREAMS-1:0] below_force,
    output logic    [NUM_STREAMS-1:0] head_flush,
    output logic                      flush_running,
    output stream_t                   flush_stream,
    output seq_t                      flush_point,
    output logic    [NUM_STREAMS-1:0] arm_reset
);

  localparam int STREAM_INDEX_BITS = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int WINDOW_BITS = (WINDOW > 1) ? $clog2(WINDOW) : 1;

  typedef logic [STREAM_INDEX_BITS-1:0] stream_index_t;
  typedef logic [WINDOW_BITS-1:0] window_index_t;
  typedef logic [WINDOW-1:0] window_t;

  typedef struct packed {
    logic late;
    logic duplicate;
    logic overrun;
  } verdict_t;

  // ---------------------------------------------------------------------------
  // Context flops
  // ---------------------------------------------------------------------------
  seq_t force_point[NUM_STREAMS];

  /* verilator lint_off UNUSEDSIGNAL */  // the window index is the low bits of a sequence
  function automatic window_index_t window_index(input seq_t seq);
    return window_index_t'(seq);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic stream_in_range(input stream_t stream);
    return 32'(stream) < NUM_STREAMS;
  endfunction

  // Window rules shared by the early check and the commit step. The taken
  // bits are the held flags or the refused marks: a refused position is
  // judged as held, so a later packet for it is a duplicate, and its fill is
  // never decided.
  function automatic verdict_t judge(input seq_t seq, input seq_t expected,
                                     input window_t taken_bits, input seq_t force_seq,
                                     input logic flush_here, input seq_t flush_seq,
                                     input logic expiry_valid, input seq_t expiry_limit);
    logic signed [SEQ_BITS-1:0] distance;
    logic                       in_window;
    logic                       held_here;
    logic                       decided;
    verdict_t                   verdict;
    distance = seq_diff(seq, expected);
    in_window = (distance >= 0) && (distance < WINDOW);
    held_here = in_window && taken_bits[window_index(seq)];
    decided = !held_here && ((expiry_valid && !seq_before(expiry_limit, seq)) || seq_before(
                             seq, force_seq) || (flush_here && seq_before(seq, flush_seq)));
    verdict.late = (distance < 0) || decided;
    verdict.duplicate = !verdict.late && held_here;
    verdict.overrun = !verdict.late && !in_window;
    return verdict;
  endfunction

  // ---------------------------------------------------------------------------
  // Early check
  // ---------------------------------------------------------------------------
  stream_index_t query_index;
  /* verilator lint_off UNUSEDSIGNAL */  // overrun is decided only at commit
  verdict_t      query_verdict;
  /* verilator lint_on UNUSEDSIGNAL */

  assign query_index = stream_index_t'(query_stream);
  assign query_verdict = judge(
      query_seq,
      next_expected[query_index],
      held[query_index] | refused[query_index],
      force_point[query_index],
      flush_running && (flush_stream == query_stream),
      flush_point,
      gexp_valid,
      gexp_minus_lag
  );

  assign query_late = query_valid && stream_in_range(query_stream) && query_verdict.late;
  assign query_duplicate = query_valid && stream_in_range(query_stream) && query_verdict.duplicate;

  // ---------------------------------------------------------------------------
  // Event step
  // ---------------------------------------------------------------------------
  stream_index_t event_index;
  seq_t          event_expected;
  window_t       event_held;
  window_t       event_taken;
  seq_t          event_force;
  logic          event_flush_here;
  verdict_t      commit_verdict;
  seq_t          expected_plus_one;

  assign event_index = stream_index_t'(event_stream);
  assign event_expected = next_expected[event_index];
  assign event_held = held[event_index];
  assign event_taken = held[event_index] | refused[event_index];
  assign event_force = force_point[event_index];
  assign event_flush_here = flush_running && (flush_stream == event_stream);
  assign expected_plus_one = event_expected + 1'b1;

  assign commit_verdict = judge(
      event_seq,
      event_expected,
      event_taken,
      event_force,
      event_flush_here,
      flush_point,
      gexp_valid,
      gexp_minus_lag
  );

  always_comb begin
    if (commit_verdict.late || event_stale) begin
      commit_result = COMMIT_LATE;
    end else if (commit_verdict.duplicate) begin
      commit_result = COMMIT_DUPLICATE;
    end else if (commit_verdict.overrun) begin
      commit_result = COMMIT_OVERRUN;
    end else begin
      commit_result = COMMIT_HELD;
    end
  end

  // Every head that is not held, refused or decided, leaves as a fill
  assign release_seq  = event_expected;
  assign release_fill = !event_held[window_index(event_expected)];

  // Flush point, one past the highest held or refused position, or NE
  window_t       rotated_held;
  window_index_t top_offset;
  logic          any_held;
  logic          flush_attached;
  logic          flush_detaching;
  logic          flush_arming;
  seq_t          held_limit;
  seq_t          new_flush_point;
  logic          new_flush_below;

  assign rotated_held = window_t'({event_taken, event_taken} >> window_index(event_expected));
  assign any_held     = |event_taken;

  always_comb begin
    top_offset = '0;
    for (int offset = 0; offset < WINDOW; offset++) begin
      if (rotated_held[offset]) begin
        top_offset = window_index_t'(offset);
      end
    end
  end

  assign flush_attached = stream_in_range(
      event_stream
  ) && (active_attached[event_index] || (armed && shadow_attached[event_index]));
  assign flush_detaching = armed && active_attached[event_index] && !shadow_attached[event_index];
  assign held_limit = any_held ? event_expected + seq_t'(top_offset) + 1'b1 : event_expected;

  // An arm in the flush step's own cycle is taken first. The context of a
  // stream that it attaches is still the old one here, so the step uses the
  // armed context directly (NE = B, nothing held), and the flush ends at once.
  assign flush_arming = arm_reset[event_index] && stream_in_range(event_stream);

  always_comb begin
    if (flush_arming) begin
      new_flush_point = boundary;
    end else if (flush_detaching && seq_before(held_limit, boundary)) begin
      new_flush_point = boundary;
    end else begin
      new_flush_point = held_limit;
    end
  end

  // The held limit is past NE exactly when a position is taken, which keeps the
  // adder off the path to flush_running
  assign new_flush_below = !flush_arming && (any_held || (flush_detaching && seq_before(
      event_expected, boundary
  )));
  assign flush_refused = event_flush && (flush_running || !flush_attached);

  // A flush whose point is already reached completes in its own step
  always_comb begin
    flush_done = 1'b0;
    if (event_flush && !flush_refused && !new_flush_below) begin
      flush_done = 1'b1;
    end else if (event_release && event_flush_here && !seq_before(
            expected_plus_one, flush_point
        )) begin
      flush_done = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-stream update
  // ---------------------------------------------------------------------------
  assign arm_reset = {NUM_STREAMS{arm_pulse}} & shadow_attached & ~active_attached;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    logic hit;

    assign hit = (event_index == stream_index_t'(stream)) && stream_in_range(event_stream);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_expected[stream] <= '0;
        held[stream]          <= '0;
        refused[stream]       <= '0;
        force_point[stream]   <= '0;
        below_force[stream]   <= 1'b0;
      end else if (arm_reset[stream]) begin
        next_expected[stream] <= boundary;
        held[stream]          <= '0;
        refused[stream]       <= '0;
        force_point[stream]   <= boundary;
        below_force[stream]   <= 1'b0;
      end else if (hit && event_release) begin
        next_expected[stream]                         <= expected_plus_one;
        held[stream][window_index(event_expected)]    <= 1'b0;
        refused[stream][window_index(event_expected)] <= 1'b0;
        below_force[stream]                           <= seq_before(expected_plus_one, event_force);
      end else if (hit && event_commit) begin
        // A packet refused a slot whose row would be held marks its position
        // refused: it arrived, so the position leaves at once as a fill
        if ((commit_result == COMMIT_HELD) && !event_no_slot) begin
          held[stream][window_index(event_seq)] <= 1'b1;
        end
        if ((commit_result == COMMIT_HELD) && event_no_slot) begin
          refused[stream][window_index(event_seq)] <= 1'b1;
        end
        if (commit_result == COMMIT_OVERRUN) begin
          force_point[stream] <= event_seq + 1'b1;
          below_force[stream] <= 1'b1;
        end
      end
    end

    assign head_held[stream]    = held[stream][window_index(next_expected[stream])];
    assign head_refused[stream] = refused[stream][window_index(next_expected[stream])];
    assign head_flush[stream] = flush_running && (flush_stream == stream_t'(stream));
  end

  // ---------------------------------------------------------------------------
  // Flush state
  // ---------------------------------------------------------------------------
  // A flush runs exactly while the head of its stream is below the flush point
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_running <= 1'b0;
      flush_stream  <= '0;
      flush_point   <= '0;
    end else if (event_flush && !flush_refused) begin
      flush_running <= new_flush_below;
      flush_stream  <= event_stream;
      flush_point   <= new_flush_point;
    end else if (event_release && event_flush_here) begin
      flush_running <= seq_before(expected_plus_one, flush_point);
    end
  end

endmodule
