// =============================================================================
// cpr_core_check.sv : stream order, drop and epoch assertions
// =============================================================================

module cpr_core_check
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS   = 4,
    parameter int NUM_STREAMS = 64,
    parameter int WINDOW      = 16
) (
    input logic clk,
    input logic rst_n,

    cpr_route_if           route,
    cpr_early_if           early,
    cpr_commit_if.monitor  commit     [NUM_PORTS],
    cpr_release_if.monitor release_bus[NUM_PORTS]
);

  localparam int STREAM_INDEX_BITS = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int WINDOW_BITS = (WINDOW > 1) ? $clog2(WINDOW) : 1;

  typedef logic [STREAM_INDEX_BITS-1:0] stream_index_t;
  typedef logic [WINDOW_BITS-1:0] window_index_t;

  // ---------------------------------------------------------------------------
  // Port unpacking
  // ---------------------------------------------------------------------------
  logic           commit_valid  [NUM_PORTS];
  logic           commit_ready  [NUM_PORTS];
  stream_t        commit_stream [NUM_PORTS];
  seq_t           commit_seq    [NUM_PORTS];
  slot_t          commit_slot   [NUM_PORTS];
  logic           commit_answer [NUM_PORTS];
  commit_result_e commit_result [NUM_PORTS];
  logic           request_valid [NUM_PORTS];
  logic           request_ready [NUM_PORTS];
  stream_t        request_stream[NUM_PORTS];
  logic           answer_valid  [NUM_PORTS];
  logic           answer_fill   [NUM_PORTS];
  slot_t          answer_slot   [NUM_PORTS];
  seq_t           answer_seq    [NUM_PORTS];
  route_t         answer_route  [NUM_PORTS];
  epoch_t         answer_epoch  [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_unpack
    assign commit_valid[port]   = commit[port].valid;
    assign commit_ready[port]   = commit[port].ready;
    assign commit_stream[port]  = commit[port].stream;
    assign commit_seq[port]     = commit[port].seq;
    assign commit_slot[port]    = commit[port].slot;
    assign commit_answer[port]  = commit[port].rsp_valid;
    assign commit_result[port]  = commit[port].rsp_result;
    assign request_valid[port]  = release_bus[port].req_valid;
    assign request_ready[port]  = release_bus[port].req_ready;
    assign request_stream[port] = release_bus[port].req_stream;
    assign answer_valid[port]   = release_bus[port].rsp_valid;
    assign answer_fill[port]    = release_bus[port].rsp_fill;
    assign answer_slot[port]    = release_bus[port].rsp_slot;
    assign answer_seq[port]     = release_bus[port].rsp_seq;
    assign answer_route[port]   = release_bus[port].rsp_route;
    assign answer_epoch[port]   = release_bus[port].rsp_epoch;
  end

  // ---------------------------------------------------------------------------
  // Requests in flight
  // ---------------------------------------------------------------------------
  // One release and one commit are outstanding per port. A commit carries the
  // route and epoch that its sequence selects when it is taken, which for a
  // held packet are those of its lookup.
  stream_index_t taken_stream[NUM_PORTS];
  stream_index_t commit_index[NUM_PORTS];
  seq_t          taken_seq   [NUM_PORTS];
  slot_t         taken_slot  [NUM_PORTS];
  epoch_t        taken_epoch [NUM_PORTS];
  route_t        taken_route [NUM_PORTS];

  function automatic logic uses_shadow(input seq_t seq);
    return route.armed && !seq_before(seq, route.boundary);
  endfunction

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_taken
    always_ff @(posedge clk) begin
      if (request_valid[port] && request_ready[port]) begin
        taken_stream[port] <= stream_index_t'(request_stream[port]);
      end
      if (commit_valid[port] && commit_ready[port]) begin
        commit_index[port] <= stream_index_t'(commit_stream[port]);
        taken_seq[port] <= commit_seq[port];
        taken_slot[port] <= commit_slot[port];
        taken_epoch[port] <= route.epoch + epoch_t'(uses_shadow(commit_seq[port]));
        taken_route[port] <= uses_shadow(
            commit_seq[port]
        ) ? route.shadow_route[stream_index_t'(commit_stream[port])] :
            route.active_route[stream_index_t'(commit_stream[port])];
      end
    end
  end

  // Early answers, kept per stream and sequence until the commit comes back
  logic early_valid;
  logic early_seen_late[NUM_STREAMS][WINDOW];
  logic early_seen_dup [NUM_STREAMS][WINDOW];
  seq_t early_seen_seq [NUM_STREAMS][WINDOW];

  assign early_valid = early.query_valid && (32'(early.query_stream) < NUM_STREAMS);

  // Copy selection at each release event, kept until its answer
  logic   taken_event   [NUM_PORTS];
  logic   event_armed   [NUM_PORTS];
  seq_t   event_boundary[NUM_PORTS];
  epoch_t event_epoch   [NUM_PORTS];
  route_t event_active  [NUM_PORTS];
  route_t event_shadow  [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_event
    always_ff @(posedge clk) begin
      taken_event[port] <= request_valid[port] && request_ready[port];
      if (taken_event[port]) begin
        event_armed[port]    <= route.armed;
        event_boundary[port] <= route.boundary;
        event_epoch[port]    <= route.epoch;
        event_active[port]   <= route.active_route[taken_stream[port]];
        event_shadow[port]   <= route.shadow_route[taken_stream[port]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference streams
  // ---------------------------------------------------------------------------
  // Applied in event order. A release answer lands one cycle after the commit
  // answer of an event one cycle younger, so releases are applied first.
  logic   known         [NUM_STREAMS];
  seq_t   expected      [NUM_STREAMS];
  logic   held          [NUM_STREAMS] [WINDOW];
  slot_t  held_slot     [NUM_STREAMS] [WINDOW];
  epoch_t held_epoch    [NUM_STREAMS] [WINDOW];
  route_t held_route    [NUM_STREAMS] [WINDOW];
  seq_t   expected_after[NUM_STREAMS];
  logic   held_after    [NUM_STREAMS] [WINDOW];

  always_comb begin
    expected_after = expected;
    held_after     = held;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (answer_valid[port]) begin
        expected_after[taken_stream[port]] = answer_seq[port] + 1'b1;
        held_after[taken_stream[port]][window_index_t'(answer_seq[port])] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        known[stream]    <= 1'b0;
        expected[stream] <= '0;
        for (int position = 0; position < WINDOW; position++) begin
          held[stream][position]            <= 1'b0;
          early_seen_late[stream][position] <= 1'b0;
          early_seen_dup[stream][position]  <= 1'b0;
        end
      end
    end else begin
      expected <= expected_after;
      held     <= held_after;

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (commit_answer[port]) begin
          early_seen_late[commit_index[port]][window_index_t'(taken_seq[port])] <= 1'b0;
          early_seen_dup[commit_index[port]][window_index_t'(taken_seq[port])]  <= 1'b0;
        end
        if (commit_answer[port] && commit_result[port] == COMMIT_HELD) begin
          held[commit_index[port]][window_index_t'(taken_seq[port])]       <= 1'b1;
          held_slot[commit_index[port]][window_index_t'(taken_seq[port])]  <= taken_slot[port];
          held_epoch[commit_index[port]][window_index_t'(taken_seq[port])] <= taken_epoch[port];
          held_route[commit_index[port]][window_index_t'(taken_seq[port])] <= taken_route[port];
        end
      end

      if (early_valid) begin
        early_seen_late[stream_index_t'(early.query_stream)][window_index_t'(early.query_seq)]
            <= early.late;
        early_seen_dup[stream_index_t'(early.query_stream)][window_index_t'(early.query_seq)]
            <= early.duplicate;
        early_seen_seq[stream_index_t'(early.query_stream)][window_index_t'(early.query_seq)]
            <= early.query_seq;
      end

      if (route.arm_pulse) begin
        for (int stream = 0; stream < NUM_STREAMS; stream++) begin
          if (route.shadow_route[stream].attached && !route.active_route[stream].attached) begin
            known[stream]    <= 1'b1;
            expected[stream] <= route.boundary;
            for (int position = 0; position < WINDOW; position++) begin
              held[stream][position]            <= 1'b0;
              early_seen_late[stream][position] <= 1'b0;
              early_seen_dup[stream][position]  <= 1'b0;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Release answers
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_release
    stream_index_t stream;
    window_index_t position;
    logic          is_held;
    logic          shadow_copy;

    assign stream      = taken_stream[port];
    assign position    = window_index_t'(answer_seq[port]);
    assign is_held     = held[stream][position];
    assign shadow_copy = event_armed[port] && !seq_before(answer_seq[port], event_boundary[port]);

    a_release_attached :
    assert property (@(posedge clk) disable iff (!rst_n) answer_valid[port] |-> known[stream]);

    a_release_consecutive :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid[port] |-> answer_seq[port] == expected[stream]);

    a_release_fill_unheld :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid[port] |-> answer_fill[port] == !is_held);

    a_release_held_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid[port] && is_held |-> answer_slot[port] == held_slot[stream][position]);

    a_release_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid[port] |-> answer_route[port].port == port_t'(port));

    a_release_epoch :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid[port] |->
        answer_epoch[port] == event_epoch[port] + epoch_t'(shadow_copy));

    a_release_route :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid[port] |->
        answer_route[port] == (shadow_copy ? event_shadow[port] : event_active[port]));

    a_release_lookup_epoch :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid[port] && is_held |->
        answer_epoch[port] == held_epoch[stream][position] &&
        answer_route[port] == held_route[stream][position]);
  end

  // ---------------------------------------------------------------------------
  // Commit answers
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_commit
    stream_index_t                stream;
    window_index_t                position;
    logic signed   [SEQ_BITS-1:0] distance;
    logic                         in_window;
    logic                         is_held;
    logic                         was_late;
    logic                         was_dup;

    assign stream = commit_index[port];
    assign position = window_index_t'(taken_seq[port]);
    assign distance = seq_diff(taken_seq[port], expected_after[stream]);
    assign in_window = (distance >= 0) && (distance < WINDOW);
    assign is_held = in_window && held_after[stream][position];
    assign was_late  = early_seen_late[stream][position]
                    && (early_seen_seq[stream][position] == taken_seq[port]);
    assign was_dup   = early_seen_dup[stream][position]
                    && (early_seen_seq[stream][position] == taken_seq[port]);

    a_commit_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_answer[port] && commit_result[port] == COMMIT_HELD |-> in_window && !is_held);

    a_commit_duplicate :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_answer[port] && commit_result[port] == COMMIT_DUPLICATE |-> is_held);

    a_commit_overrun :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_answer[port] && commit_result[port] == COMMIT_OVERRUN |-> distance >= WINDOW);

    a_commit_late :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_answer[port] && commit_result[port] == COMMIT_LATE |-> !is_held);

    a_commit_early_late :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_answer[port] && was_late |-> commit_result[port] == COMMIT_LATE);

    a_commit_early_duplicate :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_answer[port] && was_dup |->
        commit_result[port] inside {COMMIT_LATE, COMMIT_DUPLICATE});
  end

endmodule
