// =============================================================================
// cpr_stream_check.sv : stream order, slot and handshake assertions
// =============================================================================

module cpr_stream_check
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS   = 4,
    parameter int NUM_STREAMS = 64,
    parameter int WINDOW      = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                             commit_valid   [NUM_PORTS],
    input stream_t                          commit_stream  [NUM_PORTS],
    input seq_t                             commit_seq     [NUM_PORTS],
    input slot_t                            commit_slot    [NUM_PORTS],
    input logic                             commit_no_slot [NUM_PORTS],
    input logic                             release_valid  [NUM_PORTS],
    input stream_t                          release_stream [NUM_PORTS],
    input logic           [2*NUM_PORTS-1:0] grant,
    input logic                             commit_done,
    input port_t                            commit_port,
    input commit_result_e                   answer_result,
    input logic                             late_pulse,
    input logic                             duplicate_pulse,
    input logic                             overrun_pulse,
    input logic                             response_valid,
    input port_t                            response_port,
    input logic                             response_fill,
    input slot_t                            response_slot,
    input seq_t                             response_seq,
    input logic                             flush_command,
    input logic                             flush_pending,
    input logic                             flush_ack,

    input logic           event_commit,
    input logic           event_no_slot,
    input logic           event_release,
    input stream_t        event_stream,
    input seq_t           event_seq,
    input slot_t          event_slot,
    input commit_result_e commit_result,
    input logic           release_fill,
    input seq_t           release_seq,

    input seq_t                      next_expected [NUM_STREAMS],
    input logic    [     WINDOW-1:0] held          [NUM_STREAMS],
    input logic    [     WINDOW-1:0] refused       [NUM_STREAMS],
    input seq_t                      force_point   [NUM_STREAMS],
    input logic                      flush_running,
    input stream_t                   flush_stream,
    input seq_t                      flush_point,
    input logic    [NUM_STREAMS-1:0] arm_reset,
    input logic                      gexp_valid,
    input seq_t                      gexp_minus_lag,

    input logic                    armed,
    input seq_t                    boundary,
    input logic  [NUM_STREAMS-1:0] active_attached,
    input logic  [NUM_STREAMS-1:0] shadow_attached,
    input port_t                   active_port    [NUM_STREAMS],
    input port_t                   shadow_port    [NUM_STREAMS],
    input logic  [NUM_STREAMS-1:0] releasable     [  NUM_PORTS],
    input logic                    retire_ready
);

  localparam int STREAM_INDEX_BITS = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int WINDOW_BITS = (WINDOW > 1) ? $clog2(WINDOW) : 1;

  typedef logic [STREAM_INDEX_BITS-1:0] stream_index_t;
  typedef logic [WINDOW_BITS-1:0] window_index_t;

  // ---------------------------------------------------------------------------
  // Requests and answers
  // ---------------------------------------------------------------------------
  // Earlier values are kept in flops of the checker rather than taken with
  // $past, because the simulators disagree on $past of nets driven from array
  // elements.
  logic [NUM_PORTS-1:0] commit_taken;
  logic [NUM_PORTS-1:0] release_taken;
  logic [NUM_PORTS-1:0] commit_answer;
  logic [NUM_PORTS-1:0] release_answer;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic                commit_waiting;
    stream_t             commit_stream_before;
    seq_t                commit_seq_before;
    slot_t               commit_slot_before;
    logic                commit_no_slot_before;
    logic                release_waiting;
    stream_t             release_stream_before;
    logic          [1:0] commit_taken_history;
    logic          [2:0] release_taken_history;
    logic          [1:0] mask_count;
    stream_index_t       masked_stream;

    assign commit_taken[port]   = commit_valid[port] && grant[port];
    assign release_taken[port]  = release_valid[port] && grant[NUM_PORTS+port];
    assign commit_answer[port]  = commit_done && (commit_port == port_t'(port));
    assign release_answer[port] = response_valid && (response_port == port_t'(port));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        commit_waiting        <= 1'b0;
        release_waiting       <= 1'b0;
        commit_taken_history  <= '0;
        release_taken_history <= '0;
        mask_count            <= '0;
      end else begin
        commit_waiting        <= commit_valid[port] && !grant[port];
        release_waiting       <= release_valid[port] && !grant[NUM_PORTS+port];
        commit_taken_history  <= {commit_taken_history[0], commit_taken[port]};
        release_taken_history <= {release_taken_history[1:0], release_taken[port]};
        if (release_taken[port]) begin
          mask_count    <= 2'd3;
          masked_stream <= stream_index_t'(release_stream[port]);
        end else if (mask_count != '0) begin
          mask_count <= mask_count - 1'b1;
        end
      end
      commit_stream_before  <= commit_stream[port];
      commit_seq_before     <= commit_seq[port];
      commit_slot_before    <= commit_slot[port];
      commit_no_slot_before <= commit_no_slot[port];
      release_stream_before <= release_stream[port];
    end

    // Requesters hold their request until it is taken
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_waiting
        |-> commit_valid[port] && (commit_stream[port] == commit_stream_before)
            && (commit_seq[port] == commit_seq_before) && (commit_slot[port] == commit_slot_before)
            && (commit_no_slot[port] == commit_no_slot_before))
    else $error("commit request on input %0d changed before it was taken", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        release_waiting |-> release_valid[port] && (release_stream[port] == release_stream_before))
    else $error("release request on output %0d changed before it was taken", port);

    // Every taken request is answered once, at a fixed distance
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_answer[port] == commit_taken_history[1])
    else $error("commit answer on input %0d without its request", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        release_answer[port] == release_taken_history[2])
    else $error("release answer on output %0d without its request", port);

    // An egress asks only for a head offered to it, which then stays masked
    // on every output until the answer
    assert property (@(posedge clk) disable iff (!rst_n)
        release_taken[port] |-> releasable[port][stream_index_t'(release_stream[port])])
    else $error("output %0d asked for a stream that is not releasable there", port);

    for (genvar other = 0; other < NUM_PORTS; other++) begin : g_mask
      assert property (@(posedge clk) disable iff (!rst_n)
          (mask_count != '0) |-> !releasable[other][masked_stream])
      else $error("stream released on output %0d offered again before its answer", port);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("more than one request taken in a cycle");

  logic [2:0] flush_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_history <= '0;
    end else begin
      flush_history <= {flush_history[1:0], flush_command};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) flush_command |-> !flush_pending)
  else $error("flush command while another waits");

  assert property (@(posedge clk) disable iff (!rst_n) flush_ack == flush_history[2])
  else $error("flush command not answered in its cycle");

  // ---------------------------------------------------------------------------
  // Sequence order per stream
  // ---------------------------------------------------------------------------
  logic [NUM_STREAMS-1:0] release_hit;
  seq_t                   released_last   [NUM_STREAMS];
  logic [NUM_STREAMS-1:0] released_any;
  seq_t                   boundary_before;
  logic                   running_before;

  always_ff @(posedge clk) begin
    boundary_before <= boundary;
    running_before  <= rst_n;
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_order
    seq_t expected_before;
    logic stepped;
    logic reset_at_arm;

    assign release_hit[stream] = event_release && (event_stream == stream_t'(stream));

    always_ff @(posedge clk) begin
      expected_before <= next_expected[stream];
      stepped         <= release_hit[stream] && !arm_reset[stream];
      reset_at_arm    <= arm_reset[stream];
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        running_before && stepped |-> next_expected[stream] == expected_before + 1'b1)
    else $error("stream %0d head did not advance by one on its release", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        running_before && !stepped && !reset_at_arm |-> next_expected[stream] == expected_before)
    else $error("stream %0d head moved without a release", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        running_before && reset_at_arm |-> next_expected[stream] == boundary_before)
    else $error("stream %0d attached at arm without its head at the boundary", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        arm_reset[stream]
        |-> (held[stream] == '0) && (refused[stream] == '0) && !(flush_running && (flush_stream == stream_t'(stream)))
            && !((event_commit || event_release) && (event_stream == stream_t'(stream))))
    else $error("stream %0d attached at arm while it holds packets or has an event", stream);

    always_ff @(posedge clk) begin
      if (!rst_n || arm_reset[stream]) begin
        released_any[stream] <= 1'b0;
      end else if (release_hit[stream]) begin
        released_any[stream]  <= 1'b1;
        released_last[stream] <= release_seq;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        release_hit[stream] && released_any[stream]
        |-> release_seq == released_last[stream] + 1'b1)
    else $error("stream %0d released out of order", stream);
  end

  // ---------------------------------------------------------------------------
  // Held positions and their slots
  // ---------------------------------------------------------------------------
  // The checker keeps the sequence and slot of every held position apart from
  // the design, so a held bit that falls out of the window or a slot that
  // comes back changed is seen.
  seq_t                          held_seq      [NUM_STREAMS][WINDOW];
  slot_t                         held_slot     [NUM_STREAMS][WINDOW];
  logic          [SLOTS_MAX-1:0] slot_in_use;
  logic                          held_commit;
  stream_index_t                 event_index;
  slot_t                         expected_slot;

  assign held_commit   = event_commit && !event_no_slot && (commit_result == COMMIT_HELD);
  assign event_index   = stream_index_t'(event_stream);
  assign expected_slot = held_slot[event_index][window_index_t'(release_seq)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_in_use <= '0;
    end else begin
      if (held_commit) begin
        held_seq[event_index][window_index_t'(event_seq)]  <= event_seq;
        held_slot[event_index][window_index_t'(event_seq)] <= event_slot;
        slot_in_use[event_slot]                            <= 1'b1;
      end
      if (event_release && !release_fill) begin
        slot_in_use[expected_slot] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) held_commit |-> !slot_in_use[event_slot])
  else $error("slot %0d held twice", event_slot);

  logic  [1:0] release_history;
  logic        fill_before     [2];
  seq_t        sequence_before [2];
  slot_t       slot_before     [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_history <= '0;
    end else begin
      release_history <= {release_history[0], event_release};
    end
    fill_before[0] <= release_fill;
    fill_before[1] <= fill_before[0];
    sequence_before[0] <= release_seq;
    sequence_before[1] <= sequence_before[0];
    slot_before[0] <= expected_slot;
    slot_before[1] <= slot_before[0];
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      release_history[1] |-> response_valid && (response_seq == sequence_before[1])
                             && (response_fill == fill_before[1]))
  else $error("release answer differs from the released head");

  assert property (@(posedge clk) disable iff (!rst_n)
      release_history[1] && !fill_before[1] |-> response_slot == slot_before[1])
  else $error("released slot differs from the committed one");

  logic [NUM_STREAMS-1:0] window_fault;

  always_comb begin
    window_fault = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      for (int index = 0; index < WINDOW; index++) begin
        if (held[stream][index] && ((seq_diff(
                held_seq[stream][index], next_expected[stream]
            ) < 0) || (seq_diff(
                held_seq[stream][index], next_expected[stream]
            ) >= WINDOW))) begin
          window_fault[stream] = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) window_fault == '0)
  else $error("held position outside the window of streams %h", window_fault);

  // ---------------------------------------------------------------------------
  // Refused positions
  // ---------------------------------------------------------------------------
  // A packet refused a slot whose row would be held marks its position
  // refused. The checker keeps the sequence of every mark apart from the
  // design. A position is never both held and refused, a mark stays in the
  // window, is set only by such a commit, makes its head leave as a fill, and
  // is clear after the release of its position.
  seq_t                   refused_seq          [NUM_STREAMS][WINDOW];
  logic                   refused_commit;
  logic [NUM_STREAMS-1:0] overlap_fault;
  logic [NUM_STREAMS-1:0] refused_window_fault;

  assign refused_commit = event_commit && event_no_slot && (commit_result == COMMIT_HELD);

  always_ff @(posedge clk) begin
    if (refused_commit) begin
      refused_seq[event_index][window_index_t'(event_seq)] <= event_seq;
    end
  end

  always_comb begin
    overlap_fault        = '0;
    refused_window_fault = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      overlap_fault[stream] = |(held[stream] & refused[stream]);
      for (int index = 0; index < WINDOW; index++) begin
        if (refused[stream][index] && ((seq_diff(
                refused_seq[stream][index], next_expected[stream]
            ) < 0) || (seq_diff(
                refused_seq[stream][index], next_expected[stream]
            ) >= WINDOW))) begin
          refused_window_fault[stream] = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) overlap_fault == '0)
  else $error("positions both held and refused in streams %h", overlap_fault);

  assert property (@(posedge clk) disable iff (!rst_n) refused_window_fault == '0)
  else $error("refused position outside the window of streams %h", refused_window_fault);

  // A refused head is released as a fill, with no slot read
  assert property (@(posedge clk) disable iff (!rst_n)
      event_release && refused[event_index][window_index_t'(release_seq)] |-> release_fill)
  else $error("refused head of stream %0d released as a real packet", event_index);

  // The mark is set by a commit without a slot whose row is held, and by
  // nothing else. It is cleared by the release of its position and by the arm
  // that attaches its stream, and by nothing else.
  logic          [     WINDOW-1:0] refused_before[NUM_STREAMS];
  logic          [NUM_STREAMS-1:0] mark_set;
  logic          [NUM_STREAMS-1:0] mark_released;
  logic          [NUM_STREAMS-1:0] mark_reset;
  window_index_t                   mark_index;

  always_ff @(posedge clk) begin
    refused_before <= refused;
    mark_index     <= event_release ? window_index_t'(release_seq) : window_index_t'(event_seq);
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      mark_reset[stream]    <= arm_reset[stream];
      mark_set[stream]      <= refused_commit && (event_stream == stream_t'(stream));
      mark_released[stream] <= event_release && (event_stream == stream_t'(stream));
    end
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_refused
    logic [WINDOW-1:0] expected_marks;

    always_comb begin
      expected_marks = refused_before[stream];
      if (mark_set[stream]) begin
        expected_marks[mark_index] = 1'b1;
      end
      if (mark_released[stream]) begin
        expected_marks[mark_index] = 1'b0;
      end
      if (mark_reset[stream]) begin
        expected_marks = '0;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        running_before |-> refused[stream] == expected_marks)
    else
      $error("stream %0d refused marks %h, expected %h", stream, refused[stream], expected_marks);

    assert property (@(posedge clk) disable iff (!rst_n)
        running_before && mark_released[stream] && !mark_reset[stream]
        |-> !refused[stream][mark_index] && !held[stream][mark_index])
    else $error("stream %0d position still marked after its release", stream);
  end

  // ---------------------------------------------------------------------------
  // Commits without a slot and the force point
  // ---------------------------------------------------------------------------
  // A commit without a slot was counted as no slot at its input. It never
  // holds a position and never counts, and its overrun moves F like any other.
  // F of a stream moves only at an overrun of that stream or at the arm that
  // attaches it.
  logic                            answer_no_slot;
  logic          [NUM_STREAMS-1:0] force_moved;
  logic          [NUM_STREAMS-1:0] force_overrun;
  seq_t                            force_before        [NUM_STREAMS];
  seq_t                            overrun_target;
  logic          [     WINDOW-1:0] no_slot_held_before;
  stream_index_t                   no_slot_index;
  logic                            no_slot_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_no_slot <= 1'b0;
      no_slot_step   <= 1'b0;
    end else begin
      answer_no_slot <= event_commit && event_no_slot;
      no_slot_step   <= event_commit && event_no_slot && !arm_reset[event_index];
    end
    no_slot_index       <= event_index;
    no_slot_held_before <= held[event_index];
    overrun_target      <= event_seq + 1'b1;
    force_before        <= force_point;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      force_moved[stream] <= arm_reset[stream];
      force_overrun[stream] <= event_commit && (commit_result == COMMIT_OVERRUN)
                            && (event_stream == stream_t'(stream)) && !arm_reset[stream];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      answer_no_slot |-> commit_done && (answer_result != COMMIT_HELD)
                         && !late_pulse && !duplicate_pulse && !overrun_pulse)
  else $error("commit without a slot answered held or counted");

  assert property (@(posedge clk) disable iff (!rst_n)
      no_slot_step |-> held[no_slot_index] == no_slot_held_before)
  else $error("commit without a slot changed the held positions of stream %0d", no_slot_index);

  // A held commit never meets a refused position: it is a duplicate there
  assert property (@(posedge clk) disable iff (!rst_n)
      event_commit && (commit_result == COMMIT_HELD)
      |-> !refused[event_index][window_index_t'(event_seq)]
          && !held[event_index][window_index_t'(event_seq)])
  else $error("commit of stream %0d taken as held at a held or refused position", event_index);

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_force
    assert property (@(posedge clk) disable iff (!rst_n)
        running_before && force_overrun[stream] |-> force_point[stream] == overrun_target)
    else $error("stream %0d overrun did not move F past its sequence", stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        running_before && !force_overrun[stream] && !force_moved[stream]
        |-> force_point[stream] == force_before[stream])
    else $error("stream %0d F moved without an overrun", stream);
  end

  // ---------------------------------------------------------------------------
  // Releasable heads and retirement
  // ---------------------------------------------------------------------------
  logic  [NUM_STREAMS-1:0] head_decided;
  logic  [NUM_STREAMS-1:0] head_shadow;
  logic  [NUM_STREAMS-1:0] head_attached;
  port_t                   head_port     [NUM_STREAMS];
  logic  [NUM_STREAMS-1:0] retire_fault;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_head
    assign head_decided[stream]  = held[stream][window_index_t'(next_expected[stream])]
                                || refused[stream][window_index_t'(next_expected[stream])]
                                || (gexp_valid
                                 && !seq_before(
        gexp_minus_lag, next_expected[stream]
    )) || seq_before(
        next_expected[stream], force_point[stream]
    ) || (flush_running && (flush_stream == stream_t'(stream)) && seq_before(
        next_expected[stream], flush_point
    ));
    assign head_shadow[stream] = armed && !seq_before(next_expected[stream], boundary);
    assign head_attached[stream] = head_shadow[stream] ? shadow_attached[stream]
                                                       : active_attached[stream];
    assign head_port[stream] = head_shadow[stream] ? shadow_port[stream] : active_port[stream];
    assign retire_fault[stream] = active_attached[stream] && seq_before(
        next_expected[stream], boundary
    );
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_offer
    logic [NUM_STREAMS-1:0] offer_fault;

    for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
      assign offer_fault[stream] = releasable[port][stream]
                                && !(head_decided[stream] && head_attached[stream]
                                  && (head_port[stream] == port_t'(port)));
    end

    assert property (@(posedge clk) disable iff (!rst_n) offer_fault == '0)
    else $error("output %0d offered heads that are not releasable there: %h", port, offer_fault);
  end

  assert property (@(posedge clk) disable iff (!rst_n) retire_ready |-> armed)
  else $error("retire_ready while no commit is armed");

  assert property (@(posedge clk) disable iff (!rst_n) retire_ready |-> retire_fault == '0)
  else $error("retire_ready while streams %h are below the boundary", retire_fault);

endmodule
