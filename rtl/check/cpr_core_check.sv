// =============================================================================
// cpr_core_check.sv : slot, order, drop and epoch assertions
// =============================================================================

module cpr_core_check
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS   = 4,
    parameter int NUM_STREAMS = 64,
    parameter int WINDOW      = 16,
    parameter int NUM_SLOTS   = 256
) (
    input logic clk,
    input logic rst_n,

    cpr_route_if           route,
    cpr_early_if           early,
    cpr_commit_if.monitor  commit     [NUM_PORTS],
    cpr_release_if.monitor release_bus[NUM_PORTS],
    cpr_slot_if.monitor    slot       [NUM_PORTS],
    cpr_write_if.monitor   write      [NUM_PORTS],
    cpr_read_if.monitor    read       [NUM_PORTS],

    input logic [        NUM_SLOTS-1:0] list_pool,
    input logic [        NUM_SLOTS-1:0] list_freed,
    input logic                         list_candidate_valid,
    input logic [$clog2(NUM_SLOTS)-1:0] list_candidate,
    input logic                         list_return_valid,
    input logic [$clog2(NUM_SLOTS)-1:0] list_return_slot,
    input logic                         done_valid          [NUM_PORTS],
    input logic                         done_release        [NUM_PORTS],
    input logic [$clog2(NUM_SLOTS)-1:0] done_slot           [NUM_PORTS],

    input logic  [PORTS_MAX-1:0] output_enable,
    input logic                  m_axis_tvalid[NUM_PORTS],
    input logic                  m_axis_tready[NUM_PORTS],
    input beat_t                 m_axis_tdata [NUM_PORTS],
    input logic                  m_axis_tlast [NUM_PORTS]
);

  localparam int STREAM_INDEX_BITS = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int WINDOW_BITS = (WINDOW > 1) ? $clog2(WINDOW) : 1;

  localparam int SLOT_INDEX_BITS = $clog2(NUM_SLOTS);
  localparam int PORT_INDEX_BITS = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  typedef logic [STREAM_INDEX_BITS-1:0] stream_index_t;
  typedef logic [WINDOW_BITS-1:0] window_index_t;
  typedef logic [SLOT_INDEX_BITS-1:0] slot_index_t;
  typedef logic [PORT_INDEX_BITS-1:0] port_index_t;

  // ---------------------------------------------------------------------------
  // Port unpacking
  // ---------------------------------------------------------------------------
  logic           commit_valid  [NUM_PORTS];
  logic           commit_ready  [NUM_PORTS];
  stream_t        commit_stream [NUM_PORTS];
  seq_t           commit_seq    [NUM_PORTS];
  slot_t          commit_slot   [NUM_PORTS];
  logic           commit_no_slot[NUM_PORTS];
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
    assign commit_no_slot[port] = commit[port].no_slot;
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
  stream_index_t taken_stream [NUM_PORTS];
  stream_index_t commit_index [NUM_PORTS];
  seq_t          taken_seq    [NUM_PORTS];
  slot_t         taken_slot   [NUM_PORTS];
  logic          taken_no_slot[NUM_PORTS];
  epoch_t        taken_epoch  [NUM_PORTS];
  route_t        taken_route  [NUM_PORTS];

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
        taken_no_slot[port] <= commit_no_slot[port];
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

  // ---------------------------------------------------------------------------
  // Slot states
  // ---------------------------------------------------------------------------
  // Each slot is free, being written by an input, held by a stream or being
  // read by an output, kept from the unit interfaces. A release token is
  // staged until its bank write is done, and a free asked of a slot is kept
  // until the free list takes the slot back.
  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_WRITTEN,
    SLOT_HELD,
    SLOT_READ
  } slot_state_e;

  slot_state_e                   slot_state       [NUM_SLOTS];
  logic                          slot_token       [NUM_SLOTS];
  logic                          slot_asked       [NUM_SLOTS];
  port_index_t                   slot_unit        [NUM_SLOTS];
  stream_index_t                 slot_stream      [NUM_SLOTS];
  logic          [NUM_SLOTS-1:0] ghost_free;
  logic          [NUM_SLOTS-1:0] ghost_asked;
  logic          [NUM_SLOTS-1:0] list_free;
  logic          [NUM_SLOTS-1:0] list_asked;

  logic                          slot_grant       [NUM_PORTS];
  slot_index_t                   grant_index      [NUM_PORTS];
  logic                          write_fire       [NUM_PORTS];
  logic                          write_token      [NUM_PORTS];
  slot_index_t                   write_index      [NUM_PORTS];
  slot_index_t                   commit_slot_index[NUM_PORTS];
  logic                          release_real     [NUM_PORTS];
  slot_index_t                   release_index    [NUM_PORTS];
  logic                          read_fire        [NUM_PORTS];
  slot_index_t                   read_index       [NUM_PORTS];
  logic                          free_fire        [NUM_PORTS];
  slot_index_t                   free_index       [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_slot_unpack
    assign slot_grant[port]        = slot[port].grant;
    assign grant_index[port]       = slot_index_t'(slot[port].grant_slot);
    assign write_fire[port]        = write[port].valid && write[port].ready;
    assign write_token[port]       = write[port].release_slot;
    assign write_index[port]       = slot_index_t'(write[port].slot);
    assign commit_slot_index[port] = slot_index_t'(taken_slot[port]);
    assign release_real[port]      = answer_valid[port] && !answer_fill[port];
    assign release_index[port]     = slot_index_t'(answer_slot[port]);
    assign read_fire[port]         = read[port].req_valid && read[port].req_ready;
    assign read_index[port]        = slot_index_t'(read[port].req_slot);
    assign free_fire[port]         = read[port].free_valid && read[port].free_ready;
    assign free_index[port]        = slot_index_t'(read[port].free_slot);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_SLOTS; index++) begin
        slot_state[index] <= SLOT_FREE;
        slot_token[index] <= 1'b0;
        slot_asked[index] <= 1'b0;
      end
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (slot_grant[port]) begin
          slot_state[grant_index[port]] <= SLOT_WRITTEN;
          slot_unit[grant_index[port]]  <= port_index_t'(port);
        end
        if (write_fire[port] && write_token[port]) begin
          slot_token[write_index[port]] <= 1'b1;
        end
        if (done_valid[port] && done_release[port]) begin
          slot_token[slot_index_t'(done_slot[port])] <= 1'b0;
          slot_asked[slot_index_t'(done_slot[port])] <= 1'b1;
        end
        if (commit_answer[port] && commit_result[port] == COMMIT_HELD) begin
          slot_state[commit_slot_index[port]]  <= SLOT_HELD;
          slot_stream[commit_slot_index[port]] <= commit_index[port];
        end
        if (release_real[port]) begin
          slot_state[release_index[port]] <= SLOT_READ;
          slot_unit[release_index[port]]  <= port_index_t'(port);
        end
        if (free_fire[port]) begin
          slot_asked[free_index[port]] <= 1'b1;
        end
      end
      if (list_return_valid) begin
        slot_state[slot_index_t'(list_return_slot)] <= SLOT_FREE;
        slot_asked[slot_index_t'(list_return_slot)] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int index = 0; index < NUM_SLOTS; index++) begin
      ghost_free[index] = slot_state[index] == SLOT_FREE;
      ghost_asked[index] = slot_asked[index];
      list_free[index]   = list_pool[index]
          || (list_candidate_valid && list_candidate == slot_index_t'(index));
      list_asked[index]  = list_freed[index]
          || (list_return_valid && list_return_slot == slot_index_t'(index));
    end
  end

  a_slot_free_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) ghost_free == list_free);

  a_slot_asked_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) ghost_asked == list_asked);

  a_slot_return_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_return_valid |-> slot_asked[slot_index_t'(list_return_slot)]);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_slot
    a_slot_grant_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_grant[port] |-> slot_state[grant_index[port]] == SLOT_FREE);

    a_slot_write_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_fire[port] |->
        slot_state[write_index[port]] == SLOT_WRITTEN
        && slot_unit[write_index[port]] == port_index_t'(port)
        && !slot_token[write_index[port]] && !slot_asked[write_index[port]]);

    a_slot_token_staged :
    assert property (@(posedge clk) disable iff (!rst_n)
      done_valid[port] && done_release[port] |-> slot_token[slot_index_t'(done_slot[port])]);

    // A commit without a slot owns none
    a_slot_commit_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid[port] && commit_ready[port] && !commit_no_slot[port] |->
        slot_state[slot_index_t'(commit_slot[port])] == SLOT_WRITTEN
        && slot_unit[slot_index_t'(commit_slot[port])] == port_index_t'(port)
        && !slot_token[slot_index_t'(commit_slot[port])]
        && !slot_asked[slot_index_t'(commit_slot[port])]);

    a_slot_answer_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_answer[port] && !taken_no_slot[port] |->
        slot_state[commit_slot_index[port]] == SLOT_WRITTEN
        && slot_unit[commit_slot_index[port]] == port_index_t'(port)
        && !slot_asked[commit_slot_index[port]]);

    a_slot_release_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_real[port] |->
        slot_state[release_index[port]] == SLOT_HELD
        && slot_stream[release_index[port]] == taken_stream[port]);

    // An idle output can read and free in the cycle of its release answer
    a_slot_read_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_fire[port] |->
        (slot_state[read_index[port]] == SLOT_READ
         && slot_unit[read_index[port]] == port_index_t'(port))
        || (release_real[port] && release_index[port] == read_index[port]));

    a_slot_read_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_fire[port] |-> !slot_asked[read_index[port]]);

    a_slot_free_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_fire[port] |->
        ((slot_state[free_index[port]] == SLOT_READ
          && slot_unit[free_index[port]] == port_index_t'(port))
         || (release_real[port] && release_index[port] == free_index[port]))
        && !slot_asked[free_index[port]]);
  end

  // ---------------------------------------------------------------------------
  // Headers at the outputs
  // ---------------------------------------------------------------------------
  // Every header leaves in the order of the release answers of its output,
  // with the sequence and fill flag of its answer. Answers are skipped only
  // when the output was disabled after they came, or at the pick of their
  // request. One request is open per output and the next pick comes at the
  // earliest in the cycle of the previous answer, with the enable registered
  // once, so an answer is skippable when the output was low in some cycle
  // from the one before the previous answer. With the release checks
  // above, each stream leaves consecutive per output, and a packet answered
  // late or duplicate never leaves.
  localparam int PENDING_DEPTH = 64;
  localparam int PENDING_BITS = $clog2(PENDING_DEPTH);

  typedef logic [PENDING_BITS-1:0] pending_index_t;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_output
    seq_t                               pending_seq       [PENDING_DEPTH];
    logic                               pending_fill      [PENDING_DEPTH];
    route_t                             pending_route     [PENDING_DEPTH];
    logic           [PENDING_DEPTH-1:0] pending_skippable;
    pending_index_t                     pending_head;
    logic           [   PENDING_BITS:0] pending_count;
    logic                               at_header;
    logic                               header_out;
    /* verilator lint_off UNUSEDSIGNAL */
    header_t                            header;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                               header_found;
    logic                               header_skips_ok;
    logic           [   PENDING_BITS:0] header_offset;
    logic                               header_real_flags;
    logic                               enable_q;
    logic                               low_since_answer;

    assign header_out = m_axis_tvalid[port] && m_axis_tready[port] && at_header;
    assign header     = header_unpack(m_axis_tdata[port]);

    // First pending answer that matches the header
    always_comb begin
      header_found    = 1'b0;
      header_skips_ok = 1'b1;
      header_offset   = '0;
      for (int offset = 0; offset < PENDING_DEPTH; offset++) begin
        pending_index_t entry;
        entry = pending_head + pending_index_t'(offset);
        if (!header_found && offset < 32'(pending_count)) begin
          if (pending_seq[entry] == header.seq && pending_fill[entry] == header.fill
              && pending_route[entry].source == header.source
              && pending_route[entry].group == header.group) begin
            header_found  = 1'b1;
            header_offset = (PENDING_BITS + 1)'(offset);
          end else if (!pending_skippable[entry]) begin
            header_skips_ok = 1'b0;
          end
        end
      end
      header_real_flags = !header.fill || header.user_flags == '0;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        at_header        <= 1'b1;
        pending_head     <= '0;
        pending_count    <= '0;
        enable_q         <= 1'b1;
        low_since_answer <= 1'b0;
      end else begin
        logic [PENDING_BITS:0] taken;
        taken = (header_out && header_found) ? header_offset + 1'b1 : '0;
        if (m_axis_tvalid[port] && m_axis_tready[port]) begin
          at_header <= m_axis_tlast[port];
        end
        enable_q <= output_enable[port];
        if (answer_valid[port]) begin
          low_since_answer <= !enable_q || !output_enable[port];
        end else if (!output_enable[port]) begin
          low_since_answer <= 1'b1;
        end
        if (!output_enable[port]) begin
          pending_skippable <= '1;
        end
        pending_head  <= pending_head + pending_index_t'(taken);
        pending_count <= pending_count - taken + (PENDING_BITS + 1)'(answer_valid[port]);
        if (answer_valid[port]) begin
          pending_seq[pending_head+pending_index_t'(pending_count)] <= answer_seq[port];
          pending_fill[pending_head+pending_index_t'(pending_count)] <= answer_fill[port];
          pending_route[pending_head+pending_index_t'(pending_count)] <= answer_route[port];
          pending_skippable[pending_head+pending_index_t'(pending_count)] <=
              !output_enable[port] || low_since_answer;
        end
      end
    end

    a_output_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid[port] |-> pending_count < (PENDING_BITS + 1)'(PENDING_DEPTH));

    a_output_released :
    assert property (@(posedge clk) disable iff (!rst_n) header_out |-> header_found);

    a_output_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) header_out |-> header_skips_ok);

    a_output_fill_flags :
    assert property (@(posedge clk) disable iff (!rst_n) header_out |-> header_real_flags);
  end

endmodule
