// =============================================================================
// cpr_stream_formal.sv : release order, drop and epoch proofs of cpr_stream
// =============================================================================

module cpr_stream_formal
  import cpr_pkg::*;
#(
  parameter int NUM_PORTS   = 2,
  parameter int NUM_STREAMS = 4,
  parameter int WINDOW      = 4,
  parameter int NUM_SLOTS   = 8
) (
  input logic clk,
  input logic rst_n,

  // Configuration
  input logic [15:0] tick_prescaler,
  input logic [ 9:0] timeout,
  input logic [ 4:0] due_lag,

  // Table writes and commits
  input logic    table_write,
  input stream_t table_stream,
  input route_t  table_route,
  input logic    arm_request,
  input seq_t    arm_boundary,
  input logic    retire_request,

  // Lookups and commits of the inputs
  input logic    lookup_valid  [NUM_PORTS],
  input stream_t lookup_stream [NUM_PORTS],
  input seq_t    lookup_seq    [NUM_PORTS],
  input slot_t   lookup_slot   [NUM_PORTS],
  input logic    lookup_no_slot[NUM_PORTS],
  input logic    commit_start  [NUM_PORTS],

  // Picks of the outputs
  input logic    pick       [NUM_PORTS],
  input stream_t pick_stream[NUM_PORTS],

  // Flush commands
  input logic    flush_valid,
  input stream_t flush_stream
);

  localparam int STREAM_INDEX_BITS = $clog2(NUM_STREAMS);
  localparam int WINDOW_BITS       = $clog2(WINDOW);
  localparam int SLOT_INDEX_BITS   = $clog2(NUM_SLOTS);
  localparam int PORT_INDEX_BITS   = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // Sequences stay below SEQ_LIMIT, so that serial order equals numeric order
  localparam seq_t SEQ_LIMIT = 32'h4000_0000;

  typedef logic [STREAM_INDEX_BITS-1:0] stream_index_t;
  typedef logic [WINDOW_BITS-1:0]       window_index_t;
  typedef logic [SLOT_INDEX_BITS-1:0]   slot_index_t;
  typedef logic [PORT_INDEX_BITS-1:0]   port_index_t;
  typedef logic [WINDOW-1:0]            window_t;

  typedef enum logic [1:0] {
    PACKET_IDLE,
    PACKET_LOOKED_UP,
    PACKET_COMMITTING,
    PACKET_ANSWER
  } packet_state_e;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  config_t                                    cfg;
  stream_events_t                             events;
  cpr_route_if #(.NUM_STREAMS(NUM_STREAMS))   route_bus ();
  cpr_early_if                                early_bus ();
  cpr_commit_if                               commit_bus [NUM_PORTS] ();
  cpr_release_if #(.NUM_STREAMS(NUM_STREAMS)) release_bus[NUM_PORTS] ();
  cpr_flush_if                                flush_bus ();

  always_comb begin
    cfg                = '0;
    cfg.tick_prescaler = tick_prescaler;
    cfg.timeout        = timeout;
    cfg.due_lag        = due_lag;
  end

  cpr_stream #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS),
    .WINDOW     (WINDOW)
  ) dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .route      (route_bus),
    .early      (early_bus),
    .commit     (commit_bus),
    .release_bus(release_bus),
    .flush      (flush_bus),
    .events     (events)
  );

  // ---------------------------------------------------------------------------
  // One reset at the start, locked configuration
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  logic checks_on;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign checks_on = started && rst_n;

  always_comb begin
    assume (rst_n == started);
    assume (due_lag >= 5'd1 && due_lag <= 5'(LAG_MAX));
    assume (timeout >= 10'd1 && timeout <= 10'(TIMEOUT_MAX));
    assume (tick_prescaler != '0);
  end

  always_ff @(posedge clk) begin
    if (started) begin
      assume (due_lag == $past(due_lag));
      assume (tick_prescaler == $past(tick_prescaler));
    end
  end

  // ---------------------------------------------------------------------------
  // Remap model
  // ---------------------------------------------------------------------------
  // Shadow records change only while no commit is armed. Arming picks B as the
  // remap does and the swap waits for retire_ready. G is the serial maximum of
  // the looked-up sequences. No lookup comes within two cycles of an arm or a
  // swap step.
  route_t active_route[NUM_STREAMS];
  route_t shadow_route[NUM_STREAMS];
  logic   armed;
  seq_t   boundary;
  epoch_t epoch;
  logic   arm_pulse;
  logic   retire_pulse;
  logic   rebase_pulse;
  logic   g_valid;
  seq_t   g;
  logic   retire_ready;
  logic   retire_ready_seen;
  logic   step_delay;
  logic   lookup_closed;
  logic   any_attached;
  logic   rebase;
  logic   any_lookup;
  logic   reattach_busy;
  logic   arm;
  logic   retire;
  seq_t   station_next;

  packet_state_e packet_state [NUM_PORTS];
  stream_t       packet_stream[NUM_PORTS];
  seq_t          packet_seq   [NUM_PORTS];
  slot_index_t   packet_slot  [NUM_PORTS];
  epoch_t        packet_epoch [NUM_PORTS];
  logic          packet_late  [NUM_PORTS];
  logic          packet_dup   [NUM_PORTS];
  logic          packet_no_slot[NUM_PORTS];

  // An arm that attaches a stream waits for the packets of that stream still
  // in the inputs, which were routed by an earlier attachment.
  always_comb begin
    any_attached = 1'b0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      any_attached |= active_route[stream].attached;
    end
    any_lookup    = 1'b0;
    reattach_busy = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      any_lookup |= lookup_valid[port];
      if (packet_state[port] != PACKET_IDLE
          && shadow_route[stream_index_t'(packet_stream[port])].attached
          && !active_route[stream_index_t'(packet_stream[port])].attached) begin
        reattach_busy = 1'b1;
      end
    end
  end

  assign rebase        = !any_attached || !g_valid;
  assign arm           = arm_request && !armed && !any_lookup && !retire_pulse && !step_delay
                      && !reattach_busy;
  assign retire        = retire_request && armed && retire_ready_seen && !any_lookup
                      && !arm_pulse && !step_delay;
  assign lookup_closed = arm || retire || arm_pulse || retire_pulse || step_delay;

  always_comb begin
    station_next = g;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (lookup_valid[port] && g_valid && seq_before(station_next, lookup_seq[port])) begin
        station_next = lookup_seq[port];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        active_route[stream] <= '0;
        shadow_route[stream] <= '0;
      end
      armed             <= 1'b0;
      boundary          <= '0;
      epoch             <= '0;
      arm_pulse         <= 1'b0;
      retire_pulse      <= 1'b0;
      rebase_pulse      <= 1'b0;
      g_valid           <= 1'b0;
      g                 <= '0;
      retire_ready_seen <= 1'b0;
      step_delay        <= 1'b0;
    end else begin
      step_delay        <= arm_pulse || retire_pulse;
      arm_pulse         <= arm;
      retire_pulse      <= retire;
      rebase_pulse      <= arm && rebase;
      retire_ready_seen <= retire_ready && armed && !retire;
      g                 <= station_next;

      if (table_write && !armed && !arm && !retire_pulse
          && 32'(table_stream) < NUM_STREAMS) begin
        shadow_route[stream_index_t'(table_stream)] <= table_route;
      end

      if (arm) begin
        armed <= 1'b1;
        if (rebase) begin
          boundary <= arm_boundary;
          g_valid  <= 1'b1;
          g        <= arm_boundary - 1'b1;
        end else if (seq_before(g, arm_boundary)) begin
          boundary <= arm_boundary;
        end else begin
          boundary <= g + 1'b1;
        end
      end

      if (retire) begin
        armed        <= 1'b0;
        epoch        <= epoch + 1'b1;
        active_route <= shadow_route;
      end
    end
  end

  // Route data is cut to one destination bit
  always_comb begin
    if (started) begin
      assume (32'(table_route.port) < NUM_PORTS);
      assume (table_route.source == '0);
      assume (table_route.group == '0);
      assume (table_route.dest[NODE_BITS-1:1] == '0);
      assume (arm_boundary != '0 && arm_boundary < SEQ_LIMIT);
    end
  end

  assign route_bus.active_route = active_route;
  assign route_bus.shadow_route = shadow_route;
  assign route_bus.armed        = armed;
  assign route_bus.boundary     = boundary;
  assign route_bus.epoch        = epoch;
  assign route_bus.arm_pulse    = arm_pulse;
  assign route_bus.retire_pulse = retire_pulse;
  assign route_bus.rebase_pulse = rebase_pulse;
  assign route_bus.g_valid      = g_valid;
  assign route_bus.g            = g;
  assign retire_ready           = route_bus.retire_ready;

  function automatic logic uses_shadow(input seq_t seq);
    return armed && !seq_before(seq, boundary);
  endfunction

  function automatic route_t route_for(input stream_index_t stream, input seq_t seq);
    return uses_shadow(seq) ? shadow_route[stream] : active_route[stream];
  endfunction

  // ---------------------------------------------------------------------------
  // G record
  // ---------------------------------------------------------------------------
  // The record RAM is cut. A read returns some earlier G, never ahead of the
  // current one.
  seq_t record_read;

  assign record_read = dut.u_expiry.record_data;

  always_comb begin
    if (started) begin
      assume (record_read <= g);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference streams
  // ---------------------------------------------------------------------------
  // Written from the window rules of the specification and applied in the
  // cycle the unit takes an event. The expiry limit G_exp - L is that of the
  // expiry pipeline, whose record is cut.
  seq_t        ref_expected   [NUM_STREAMS];
  window_t     ref_held       [NUM_STREAMS];
  window_t     ref_refused    [NUM_STREAMS];
  slot_index_t ref_slot       [NUM_STREAMS][WINDOW];
  seq_t        ref_force      [NUM_STREAMS];
  logic        ref_flush_running;
  stream_t     ref_flush_stream;
  seq_t        ref_flush_point;
  logic        expiry_valid;
  seq_t        expiry_limit;

  assign expiry_valid = dut.u_expiry.gexp_valid;
  assign expiry_limit = dut.u_expiry.gexp_minus_lag;

  function automatic logic in_window(input stream_index_t stream, input seq_t seq);
    return seq_diff(seq, ref_expected[stream]) >= 0
        && seq_diff(seq, ref_expected[stream]) < WINDOW;
  endfunction

  function automatic logic held_at(input stream_index_t stream, input seq_t seq);
    return in_window(stream, seq) && ref_held[stream][window_index_t'(seq)];
  endfunction

  // Refused: a packet without a slot arrived for the position (section 8.4)
  function automatic logic refused_at(input stream_index_t stream, input seq_t seq);
    return in_window(stream, seq) && ref_refused[stream][window_index_t'(seq)];
  endfunction

  // Held or refused: never decided, and a later packet is a duplicate
  function automatic logic taken_at(input stream_index_t stream, input seq_t seq);
    return held_at(stream, seq) || refused_at(stream, seq);
  endfunction

  function automatic logic decided(input stream_index_t stream, input seq_t seq);
    return !taken_at(stream, seq)
        && ((expiry_valid && !seq_before(expiry_limit, seq))
         || seq_before(seq, ref_force[stream])
         || (ref_flush_running && stream_index_t'(ref_flush_stream) == stream
             && seq_before(seq, ref_flush_point)));
  endfunction

  function automatic commit_result_e verdict(input stream_index_t stream, input seq_t seq);
    if (seq_before(seq, ref_expected[stream]) || decided(stream, seq)) begin
      return COMMIT_LATE;
    end else if (taken_at(stream, seq)) begin
      return COMMIT_DUPLICATE;
    end else if (in_window(stream, seq)) begin
      return COMMIT_HELD;
    end
    return COMMIT_OVERRUN;
  endfunction

  // Head releasable to an output
  function automatic logic head_ready(input stream_index_t stream, input port_index_t port);
    seq_t   head;
    route_t head_route;
    head       = ref_expected[stream];
    head_route = route_for(stream, head);
    return head_route.attached && head_route.port == port_t'(port)
        && (taken_at(stream, head) || decided(stream, head));
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs: lookup, commit, answer
  // ---------------------------------------------------------------------------
  logic           commit_taken [NUM_PORTS];
  logic           commit_answer[NUM_PORTS];
  commit_result_e commit_result[NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_commit
    assign commit_bus[port].valid  = rst_n && (packet_state[port] == PACKET_COMMITTING);
    assign commit_bus[port].stream = packet_stream[port];
    assign commit_bus[port].seq    = packet_seq[port];
    assign commit_bus[port].slot   = slot_t'(packet_slot[port]);
    assign commit_bus[port].epoch  = packet_epoch[port];
    assign commit_bus[port].no_slot = packet_no_slot[port];
    assign commit_taken[port]      = commit_bus[port].valid && commit_bus[port].ready;
    assign commit_answer[port]     = commit_bus[port].rsp_valid;
    assign commit_result[port]     = commit_bus[port].rsp_result;
  end

  // One lookup a cycle, routed by the copy its sequence selects
  logic    query_valid;
  stream_t query_stream;
  seq_t    query_seq;

  always_comb begin
    query_valid  = 1'b0;
    query_stream = '0;
    query_seq    = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (lookup_valid[port]) begin
        query_valid  = 1'b1;
        query_stream = lookup_stream[port];
        query_seq    = lookup_seq[port];
      end
    end
  end

  assign early_bus.query_valid  = rst_n && query_valid;
  assign early_bus.query_stream = query_stream;
  assign early_bus.query_seq    = query_seq;

  always_comb begin
    if (started) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (lookup_valid[port]) begin
          assume (!lookup_closed);
          assume (g_valid);
          assume (packet_state[port] == PACKET_IDLE);
          assume (32'(lookup_stream[port]) < NUM_STREAMS);
          assume (route_for(stream_index_t'(lookup_stream[port]), lookup_seq[port]).attached);
          assume (lookup_seq[port] != '0 && lookup_seq[port] < SEQ_LIMIT);
          assume (32'(lookup_slot[port]) < NUM_SLOTS);
          for (int other = 0; other < NUM_PORTS; other++) begin
            if (other != port) begin
              assume (!lookup_valid[other]);
              if (packet_state[other] != PACKET_IDLE) begin
                assume (slot_index_t'(lookup_slot[port]) != packet_slot[other]);
              end
            end
          end
          for (int stream = 0; stream < NUM_STREAMS; stream++) begin
            for (int position = 0; position < WINDOW; position++) begin
              if (ref_held[stream][position]) begin
                assume (slot_index_t'(lookup_slot[port]) != ref_slot[stream][position]);
              end
            end
          end
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_packet
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        packet_state[port] <= PACKET_IDLE;
      end else begin
        case (packet_state[port])
          PACKET_IDLE: begin
            if (lookup_valid[port]) begin
              packet_state[port] <= commit_start[port] ? PACKET_COMMITTING : PACKET_LOOKED_UP;
            end
          end
          PACKET_LOOKED_UP: begin
            if (commit_start[port]) begin
              packet_state[port] <= PACKET_COMMITTING;
            end
          end
          PACKET_COMMITTING: begin
            if (commit_taken[port]) begin
              packet_state[port] <= PACKET_ANSWER;
            end
          end
          default: begin
            if (commit_answer[port]) begin
              packet_state[port] <= PACKET_IDLE;
            end
          end
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (lookup_valid[port]) begin
        packet_stream[port] <= lookup_stream[port];
        packet_seq[port]    <= lookup_seq[port];
        packet_slot[port]   <= slot_index_t'(lookup_slot[port]);
        packet_epoch[port]  <= epoch + epoch_t'(uses_shadow(lookup_seq[port]));
        packet_late[port]   <= early_bus.late;
        packet_dup[port]    <= early_bus.duplicate;
        packet_no_slot[port] <= lookup_no_slot[port];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs: pick, request, answer
  // ---------------------------------------------------------------------------
  // As the egress does: pick from the releasable vector, hold the request
  // until it is taken, and pick again at the earliest in the answer cycle.
  logic                   request_valid [NUM_PORTS];
  stream_t                request_stream[NUM_PORTS];
  logic                   request_taken [NUM_PORTS];
  logic                   waiting       [NUM_PORTS];
  logic                   answer_valid  [NUM_PORTS];
  logic                   answer_fill   [NUM_PORTS];
  slot_t                  answer_slot   [NUM_PORTS];
  seq_t                   answer_seq    [NUM_PORTS];
  route_t                 answer_route  [NUM_PORTS];
  epoch_t                 answer_epoch  [NUM_PORTS];
  logic [NUM_STREAMS-1:0] releasable    [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_release
    assign release_bus[port].req_valid  = rst_n && request_valid[port];
    assign release_bus[port].req_stream = request_stream[port];
    assign request_taken[port]          = release_bus[port].req_valid
                                       && release_bus[port].req_ready;
    assign answer_valid[port]           = release_bus[port].rsp_valid;
    assign answer_fill[port]            = release_bus[port].rsp_fill;
    assign answer_slot[port]            = release_bus[port].rsp_slot;
    assign answer_seq[port]             = release_bus[port].rsp_seq;
    assign answer_route[port]           = release_bus[port].rsp_route;
    assign answer_epoch[port]           = release_bus[port].rsp_epoch;
    assign releasable[port]             = release_bus[port].releasable;

    always_comb begin
      if (started && pick[port]) begin
        assume (!request_valid[port]);
        assume (!waiting[port] || answer_valid[port]);
        assume (32'(pick_stream[port]) < NUM_STREAMS);
        assume (releasable[port][stream_index_t'(pick_stream[port])]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        request_valid[port]  <= 1'b0;
        request_stream[port] <= '0;
        waiting[port]        <= 1'b0;
      end else begin
        if (pick[port]) begin
          request_valid[port]  <= 1'b1;
          request_stream[port] <= pick_stream[port];
        end else if (request_taken[port]) begin
          request_valid[port] <= 1'b0;
        end

        if (request_taken[port]) begin
          waiting[port] <= 1'b1;
        end else if (answer_valid[port]) begin
          waiting[port] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flush commands, one at a time
  // ---------------------------------------------------------------------------
  logic    flush_waiting;
  logic    flush_taken;
  stream_t flush_taken_stream;

  assign flush_bus.cmd_valid  = rst_n && flush_valid;
  assign flush_bus.cmd_stream = flush_stream;

  always_comb begin
    if (started && flush_valid) begin
      assume (!flush_waiting);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_waiting      <= 1'b0;
      flush_taken        <= 1'b0;
      flush_taken_stream <= '0;
    end else begin
      flush_taken        <= flush_valid;
      flush_taken_stream <= flush_stream;
      if (flush_valid) begin
        flush_waiting <= 1'b1;
      end else if (flush_bus.cmd_ack) begin
        flush_waiting <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events as seen on the interfaces
  // ---------------------------------------------------------------------------
  // A request taken in one cycle is the event of the next. A flush command
  // is captured in the cycle after it and takes the event slot after that.
  logic          taken_any;
  logic          taken_release;
  port_index_t   taken_port;
  logic          event_commit;
  logic          event_release;
  logic          event_flush;
  port_index_t   event_port;
  stream_t       event_stream;
  stream_index_t event_index;
  seq_t          event_seq;
  slot_index_t   event_slot;
  logic          event_no_slot;
  int            taken_count;

  always_comb begin
    taken_any     = 1'b0;
    taken_release = 1'b0;
    taken_port    = '0;
    taken_count   = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (commit_taken[port]) begin
        taken_any   = 1'b1;
        taken_port  = port_index_t'(port);
        taken_count = taken_count + 1;
      end
      if (request_taken[port]) begin
        taken_any     = 1'b1;
        taken_release = 1'b1;
        taken_port    = port_index_t'(port);
        taken_count   = taken_count + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_commit  <= 1'b0;
      event_release <= 1'b0;
      event_flush   <= 1'b0;
      event_port    <= '0;
      event_stream  <= '0;
      event_seq     <= '0;
      event_slot    <= '0;
      event_no_slot <= 1'b0;
    end else begin
      event_commit  <= taken_any && !taken_release;
      event_release <= taken_release;
      event_flush   <= flush_taken;
      event_port    <= taken_port;
      event_seq     <= packet_seq[taken_port];
      event_slot    <= packet_slot[taken_port];
      event_no_slot <= taken_any && !taken_release && packet_no_slot[taken_port];
      if (flush_taken) begin
        event_stream <= flush_taken_stream;
      end else if (taken_release) begin
        event_stream <= request_stream[taken_port];
      end else begin
        event_stream <= packet_stream[taken_port];
      end
    end
  end

  assign event_index = stream_index_t'(event_stream);

  // ---------------------------------------------------------------------------
  // Reference update and predicted answers
  // ---------------------------------------------------------------------------
  commit_result_e event_verdict;
  logic           event_ready;
  seq_t           release_head;
  logic           release_held;
  logic           flush_attached;
  logic           flush_refused;
  seq_t           flush_limit;
  seq_t           flush_new_point;

  assign event_verdict = verdict(event_index, event_seq);
  assign event_ready   = head_ready(event_index, event_port);
  assign release_head  = ref_expected[event_index];
  assign release_held  = held_at(event_index, release_head);

  // A packet dropped for want of a slot commits without one. It holds
  // nothing and marks a free position refused, which is answered as late.
  commit_result_e event_answer;

  assign event_answer = (event_no_slot && event_verdict == COMMIT_HELD) ? COMMIT_LATE
                                                                        : event_verdict;

  // Flush point: one past the highest held or refused position, at least B
  // when detaching
  always_comb begin
    flush_limit = ref_expected[event_index];
    for (int offset = 0; offset < WINDOW; offset++) begin
      if (taken_at(event_index, ref_expected[event_index] + seq_t'(offset))) begin
        flush_limit = ref_expected[event_index] + seq_t'(offset) + 1'b1;
      end
    end
    flush_new_point = flush_limit;
    if (armed && active_route[event_index].attached && !shadow_route[event_index].attached
        && seq_before(flush_limit, boundary)) begin
      flush_new_point = boundary;
    end
    flush_attached = 32'(event_stream) < NUM_STREAMS
                  && (active_route[event_index].attached
                   || (armed && shadow_route[event_index].attached));
    flush_refused = ref_flush_running || !flush_attached;
  end

  logic           expect_commit;
  port_index_t    expect_commit_port;
  commit_result_e expect_commit_result;
  logic           expect_ack;
  logic           expect_error;
  logic           expect_release   [2];
  port_index_t    expect_port      [2];
  stream_index_t  expect_stream    [2];
  seq_t           expect_seq       [2];
  logic           expect_fill      [2];
  slot_index_t    expect_slot      [2];
  route_t         expect_route     [2];
  epoch_t         expect_epoch     [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        ref_expected[stream] <= '0;
        ref_held[stream]     <= '0;
        ref_refused[stream]  <= '0;
        ref_force[stream]    <= '0;
      end
      ref_flush_running <= 1'b0;
      ref_flush_stream  <= '0;
      ref_flush_point   <= '0;
      expect_commit     <= 1'b0;
      expect_ack        <= 1'b0;
      expect_error      <= 1'b0;
      expect_release[0] <= 1'b0;
      expect_release[1] <= 1'b0;
    end else begin
      expect_commit        <= event_commit;
      expect_commit_port   <= event_port;
      expect_commit_result <= event_answer;
      expect_ack           <= event_flush;
      expect_error         <= event_flush && flush_refused;
      expect_release[0]    <= event_release;
      expect_port[0]       <= event_port;
      expect_stream[0]     <= event_index;
      expect_seq[0]        <= release_head;
      expect_fill[0]       <= !release_held;
      expect_slot[0]       <= ref_slot[event_index][window_index_t'(release_head)];
      expect_route[0]      <= route_for(event_index, release_head);
      expect_epoch[0]      <= epoch + epoch_t'(uses_shadow(release_head));
      expect_release[1]    <= expect_release[0];
      expect_port[1]       <= expect_port[0];
      expect_stream[1]     <= expect_stream[0];
      expect_seq[1]        <= expect_seq[0];
      expect_fill[1]       <= expect_fill[0];
      expect_slot[1]       <= expect_slot[0];
      expect_route[1]      <= expect_route[0];
      expect_epoch[1]      <= expect_epoch[0];

      if (event_commit && event_verdict == COMMIT_HELD && !event_no_slot) begin
        ref_held[event_index][window_index_t'(event_seq)] <= 1'b1;
        ref_slot[event_index][window_index_t'(event_seq)] <= event_slot;
      end
      if (event_commit && event_verdict == COMMIT_HELD && event_no_slot) begin
        ref_refused[event_index][window_index_t'(event_seq)] <= 1'b1;
      end
      if (event_commit && event_verdict == COMMIT_OVERRUN) begin
        ref_force[event_index] <= event_seq + 1'b1;
      end

      if (event_release) begin
        ref_expected[event_index]                              <= release_head + 1'b1;
        ref_held[event_index][window_index_t'(release_head)] <= 1'b0;
        ref_refused[event_index][window_index_t'(release_head)] <= 1'b0;
        if (ref_flush_running && stream_index_t'(ref_flush_stream) == event_index
            && !seq_before(release_head + 1'b1, ref_flush_point)) begin
          ref_flush_running <= 1'b0;
        end
      end

      if (event_flush && !flush_refused) begin
        ref_flush_running <= seq_before(ref_expected[event_index], flush_new_point);
        ref_flush_stream  <= event_stream;
        ref_flush_point   <= flush_new_point;
      end

      // Attach at the arm step
      if (arm_pulse) begin
        for (int stream = 0; stream < NUM_STREAMS; stream++) begin
          if (shadow_route[stream].attached && !active_route[stream].attached) begin
            ref_expected[stream] <= boundary;
            ref_held[stream]     <= '0;
            ref_refused[stream]  <= '0;
            ref_force[stream]    <= boundary;
          end
        end
      end
    end
  end

`ifndef REACH_ONLY
  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checks_on) begin
      // One event a cycle, none while a flush waits for its slot
      assert (taken_count <= 1);
      assert (!(flush_taken && taken_any));

      // A release takes a releasable head
      if (event_release) begin
        assert (event_ready);
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        // Commit answers: one per commit, with the window verdict
        assert (commit_answer[port] == (expect_commit && expect_commit_port == port_index_t'(port)));
        if (commit_answer[port]) begin
          assert (commit_result[port] == expect_commit_result);
          if (packet_late[port]) begin
            assert (commit_result[port] == COMMIT_LATE);
          end
          if (packet_dup[port]) begin
            assert (commit_result[port] inside {COMMIT_LATE, COMMIT_DUPLICATE});
          end
        end

        // Release answers: the head, in order, as itself or as a fill
        assert (answer_valid[port] == (expect_release[1] && expect_port[1] == port_index_t'(port)));
        if (answer_valid[port]) begin
          assert (answer_seq[port] == expect_seq[1]);
          assert (answer_fill[port] == expect_fill[1]);
          if (!expect_fill[1]) begin
            assert (answer_slot[port] == slot_t'(expect_slot[1]));
          end

          // Route and epoch of the copy its sequence selects
          assert (answer_route[port] == expect_route[1]);
          assert (answer_route[port].port == port_t'(port));
          assert (answer_epoch[port] == expect_epoch[1]);
        end
      end

      // Flush answers
      assert (flush_bus.cmd_ack == expect_ack);
      if (expect_ack) begin
        assert (flush_bus.cmd_error == expect_error);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive invariants
  // ---------------------------------------------------------------------------
  logic                   rebase_delay;
  logic [NUM_STREAMS-1:0] model_past_boundary;
  logic [NUM_STREAMS-1:0] model_touched;
  logic                   model_retire_ready;
  logic                   all_past;

  always_comb begin
    all_past = 1'b1;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (active_route[stream].attached && !model_past_boundary[stream]) begin
        all_past = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rebase_delay        <= 1'b0;
      model_past_boundary <= '0;
      model_touched       <= '0;
      model_retire_ready  <= 1'b0;
    end else begin
      rebase_delay       <= rebase_pulse;
      model_retire_ready <= armed && all_past;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        model_past_boundary[stream] <= armed && !seq_before(ref_expected[stream], boundary);
        model_touched[stream]       <= (arm_pulse && shadow_route[stream].attached
                                        && !active_route[stream].attached)
                                    || (event_release && event_index == stream_index_t'(stream));
      end
    end
  end

  // Stream with a context in use
  function automatic logic live(input stream_index_t stream);
    return active_route[stream].attached
        || (armed && !arm_pulse && shadow_route[stream].attached);
  endfunction

  // Sequence of the held flag at a window index
  function automatic seq_t held_seq(input stream_index_t stream, input window_index_t position);
    return ref_expected[stream] + seq_t'(window_index_t'(position - window_index_t'(ref_expected[stream])));
  endfunction

  // The unit state equals the reference, stage by stage, so that induction
  // closes after a few steps.
  int in_flight [NUM_STREAMS];
  int port_busy [NUM_PORTS];

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_busy[port] = int'(request_valid[port])
                      + int'(event_release && event_port == port_index_t'(port))
                      + int'(expect_release[0] && expect_port[0] == port_index_t'(port))
                      + int'(expect_release[1] && expect_port[1] == port_index_t'(port));
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      in_flight[stream] = 0;
      if (event_release && event_index == stream_index_t'(stream)) begin
        in_flight[stream] = in_flight[stream] + 1;
      end
      for (int stage = 0; stage < 2; stage++) begin
        if (expect_release[stage] && expect_stream[stage] == stream_index_t'(stream)) begin
          in_flight[stream] = in_flight[stream] + 1;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (request_valid[port] && stream_index_t'(request_stream[port]) == stream_index_t'(stream)) begin
          in_flight[stream] = in_flight[stream] + 1;
        end
      end
    end
  end

  // The bounded run checks the properties alone. These state invariants are
  // needed only by the induction step.
`ifndef BOUNDED
  always_comb begin
    if (checks_on) begin
      // Event register and flush capture
      assert (dut.event_commit == event_commit);
      assert (dut.event_release == event_release);
      assert (dut.event_flush == event_flush);
      assert (!(event_commit && event_release) && !(event_flush && (event_commit || event_release)));
      if (event_commit || event_release || event_flush) begin
        assert (dut.event_stream == event_stream);
      end
      if (event_commit || event_release) begin
        assert (dut.event_port == port_t'(event_port));
        assert (32'(event_stream) < NUM_STREAMS);
      end
      if (event_commit) begin
        assert (event_stream == packet_stream[event_port]);
        assert (event_seq == packet_seq[event_port]);
        assert (event_slot == packet_slot[event_port]);
        assert (dut.event_epoch == packet_epoch[event_port]);
        assert (dut.event_seq == event_seq);
        assert (dut.event_slot == slot_t'(event_slot));
        assert (dut.event_no_slot == event_no_slot);
        assert (32'(event_stream) < NUM_STREAMS);
      end
      assert (dut.flush_pending == flush_taken);
      if (flush_taken) begin
        assert (dut.flush_pending_stream == flush_taken_stream);
      end
      assert (flush_waiting == (flush_taken || event_flush || expect_ack));
      assert (!(flush_taken && (event_flush || expect_ack)) && !(event_flush && expect_ack));

      // Registered head state
      assert (dut.u_release.past_boundary == model_past_boundary);
      assert (dut.touched_delay == model_touched);
      assert (dut.u_release.retire_ready == model_retire_ready);
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (dut.u_expiry.expired[stream] && !model_touched[stream] && live(stream_index_t'(stream))) begin
          assert (expiry_valid && !seq_before(expiry_limit, ref_expected[stream]));
        end
        if (dut.u_release.head_ready[stream] || in_flight[stream] != 0) begin
          assert (ref_expected[stream] <= g || (armed && ref_expected[stream] < boundary)
                  || (in_flight[stream] != 0 && !(event_release && event_index == stream_index_t'(stream))
                      && !(request_valid[0] && stream_index_t'(request_stream[0]) == stream_index_t'(stream))
                      && !(request_valid[NUM_PORTS-1] && stream_index_t'(request_stream[NUM_PORTS-1]) == stream_index_t'(stream))));
        end
        if (dut.u_release.head_ready[stream]) begin
          assert (head_ready(stream_index_t'(stream), port_index_t'(dut.u_release.head_port[stream])));
          assert (!(event_release && event_index == stream_index_t'(stream)));
          assert (!(expect_release[0] && expect_stream[0] == stream_index_t'(stream)));
          for (int port = 0; port < NUM_PORTS; port++) begin
            if (request_valid[port] && stream_index_t'(request_stream[port]) == stream_index_t'(stream)) begin
              assert (port_t'(port) == dut.u_release.head_port[stream]);
            end
          end
        end
        if (armed && model_past_boundary[stream]) begin
          assert (ref_expected[stream] >= boundary);
        end
        if (armed && (model_retire_ready || retire_ready_seen) && active_route[stream].attached) begin
          assert (ref_expected[stream] >= boundary);
          if (!shadow_route[stream].attached) begin
            assert (in_flight[stream] == 0);
          end
        end
      end

      // Remap steps
      if (arm_pulse) begin
        assert (armed && !retire_pulse);
      end
      if (rebase_pulse) begin
        assert (arm_pulse && !any_attached);
      end
      assert (dut.u_expiry.rebase_delay == rebase_delay);
      if (rebase_delay) begin
        assert (!any_attached && step_delay);
      end
      if (retire_pulse) begin
        assert (!armed);
      end
      if (armed || any_attached) begin
        assert (g_valid);
      end

      // A stream attached at this arm step was attached nowhere before
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (arm_pulse && shadow_route[stream].attached && !active_route[stream].attached) begin
          assert (in_flight[stream] == 0);
          for (int port = 0; port < NUM_PORTS; port++) begin
            assert (!releasable[port][stream]);
            if (packet_state[port] != PACKET_IDLE) begin
              assert (stream_index_t'(packet_stream[port]) != stream_index_t'(stream));
            end
          end
        end
      end

      // Contexts of streams attached nowhere are empty, and a detaching
      // stream holds nothing at or past B
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (!live(stream_index_t'(stream))) begin
          assert (ref_held[stream] == '0);
          assert (ref_refused[stream] == '0);
        end
        assert ((ref_held[stream] & ref_refused[stream]) == '0);
        for (int position = 0; position < WINDOW; position++) begin
          if (armed && active_route[stream].attached && !shadow_route[stream].attached
              && (ref_held[stream][position] || ref_refused[stream][position])) begin
            assert (seq_before(held_seq(stream_index_t'(stream), window_index_t'(position)),
                               boundary));
          end
        end
        if (armed && shadow_route[stream].attached && !active_route[stream].attached
            && !arm_pulse) begin
          assert (ref_expected[stream] >= boundary);
        end
      end
      if (ref_flush_running) begin
        assert (live(stream_index_t'(ref_flush_stream)));
        if (armed && !shadow_route[stream_index_t'(ref_flush_stream)].attached) begin
          assert (ref_flush_point <= boundary);
        end
      end

      // Route records as written
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        assert (32'(active_route[stream].port) < NUM_PORTS);
        assert (32'(shadow_route[stream].port) < NUM_PORTS);
        assert (active_route[stream].source == '0 && shadow_route[stream].source == '0);
        assert (active_route[stream].group == '0 && shadow_route[stream].group == '0);
        assert (active_route[stream].dest[NODE_BITS-1:1] == '0);
        assert (shadow_route[stream].dest[NODE_BITS-1:1] == '0);
      end

      // Sequence ranges: G and everything derived from it stay below the limit
      if (dut.u_expiry.read_value_valid && !rebase_pulse) begin
        assert (dut.u_expiry.read_value <= g);
      end
      assert (g < SEQ_LIMIT);
      assert (boundary <= SEQ_LIMIT);
      assert (ref_flush_point <= SEQ_LIMIT);
      if (dut.u_expiry.gexp_valid) begin
        assert (dut.u_expiry.gexp_loaded);
      end
      if (dut.u_expiry.gexp_loaded && !rebase_pulse) begin
        assert (dut.u_expiry.gexp <= g);
      end
      if (dut.u_expiry.gexp_valid) begin
        assert (expiry_limit + seq_t'(due_lag) <= dut.u_expiry.gexp);
      end
      if (ref_flush_running) begin
        assert (32'(ref_flush_stream) < NUM_STREAMS);
        assert (seq_before(ref_expected[stream_index_t'(ref_flush_stream)], ref_flush_point));
        assert (ref_flush_point <= g + 1'b1
                || (armed && ref_flush_point == boundary
                    && active_route[stream_index_t'(ref_flush_stream)].attached
                    && !shadow_route[stream_index_t'(ref_flush_stream)].attached));
      end
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        assert (ref_expected[stream] <= SEQ_LIMIT);
        assert (ref_force[stream] <= SEQ_LIMIT);
        if (live(stream_index_t'(stream)) && seq_before(ref_expected[stream], ref_force[stream])) begin
          assert (ref_force[stream] <= g + 1'b1);
        end
        for (int position = 0; position < WINDOW; position++) begin
          if (ref_held[stream][position] || ref_refused[stream][position]) begin
            assert (held_seq(stream_index_t'(stream), window_index_t'(position)) <= g);
          end
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (packet_state[port] != PACKET_IDLE) begin
          assert (packet_seq[port] != '0 && packet_seq[port] < SEQ_LIMIT);
          assert (seq_before(packet_seq[port], ref_expected[stream_index_t'(packet_stream[port])])
                  || packet_epoch[port] == epoch + epoch_t'(uses_shadow(packet_seq[port])));
          assert (seq_before(packet_seq[port], ref_expected[stream_index_t'(packet_stream[port])])
                  || (route_for(stream_index_t'(packet_stream[port]), packet_seq[port]).attached
                      && packet_seq[port] <= g));
        end
      end

      // Contexts
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        assert (dut.u_context.next_expected[stream] == ref_expected[stream]);
        assert (dut.u_context.held[stream] == ref_held[stream]);
        assert (dut.u_context.refused[stream] == ref_refused[stream]);
        assert (dut.u_context.force_point[stream] == ref_force[stream]);
        assert (dut.u_context.below_force[stream]
                == seq_before(ref_expected[stream], ref_force[stream]));
        for (int position = 0; position < WINDOW; position++) begin
          if (ref_held[stream][position]) begin
            assert (dut.u_pointers.g_array.memory[stream * WINDOW + position]
                    == 16'(ref_slot[stream][position]));
          end
        end
      end
      assert (dut.u_context.flush_running == ref_flush_running);
      if (ref_flush_running) begin
        assert (dut.u_context.flush_stream == ref_flush_stream);
        assert (dut.u_context.flush_point == ref_flush_point);
      end

      // Commit answers in flight
      assert (dut.commit_done == expect_commit);
      if (expect_commit) begin
        assert (dut.commit_port == port_t'(expect_commit_port));
        assert (dut.commit_answer == expect_commit_result);
      end
      assert (!(event_commit && expect_commit && event_port == expect_commit_port));
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert ((packet_state[port] == PACKET_ANSWER)
                == ((event_commit && event_port == port_index_t'(port))
                 || (expect_commit && expect_commit_port == port_index_t'(port))));
        if (packet_state[port] != PACKET_IDLE) begin
          assert (32'(packet_stream[port]) < NUM_STREAMS);
          assert (32'(packet_slot[port]) < NUM_SLOTS);
        end
        if (packet_state[port] == PACKET_LOOKED_UP || packet_state[port] == PACKET_COMMITTING) begin
          if (packet_late[port]) begin
            assert (verdict(stream_index_t'(packet_stream[port]), packet_seq[port]) == COMMIT_LATE);
          end
          if (packet_dup[port]) begin
            assert (verdict(stream_index_t'(packet_stream[port]), packet_seq[port])
                    inside {COMMIT_LATE, COMMIT_DUPLICATE});
          end
        end
        if (event_commit && event_port == port_index_t'(port)) begin
          if (packet_late[port]) begin
            assert (event_verdict == COMMIT_LATE);
          end
          if (packet_dup[port]) begin
            assert (event_verdict inside {COMMIT_LATE, COMMIT_DUPLICATE});
          end
        end
        if (expect_commit && expect_commit_port == port_index_t'(port)) begin
          if (packet_late[port]) begin
            assert (expect_commit_result == COMMIT_LATE);
          end
          if (packet_dup[port]) begin
            assert (expect_commit_result inside {COMMIT_LATE, COMMIT_DUPLICATE});
          end
        end
      end

      // Release answers in flight
      for (int stage = 0; stage < 2; stage++) begin
        if (expect_release[stage]) begin
          assert (expect_route[stage].attached);
          assert (expect_route[stage].port == port_t'(expect_port[stage]));
          assert (expect_seq[stage] + 1'b1 == ref_expected[expect_stream[stage]]);
          assert (route_for(expect_stream[stage], expect_seq[stage]).attached);
          assert (expect_seq[stage] <= g || (armed && expect_seq[stage] < boundary));
          if (stage == 0 && armed && model_past_boundary[expect_stream[stage]]) begin
            assert (expect_seq[stage] >= boundary);
          end
          if (stage == 1 && armed && model_retire_ready && active_route[expect_stream[stage]].attached) begin
            assert (expect_seq[stage] >= boundary);
          end
        end
      end
      assert (dut.stage_valid == expect_release[0]);
      if (expect_release[0]) begin
        assert (dut.stage_port == port_t'(expect_port[0]));
        assert (dut.stage_fill == expect_fill[0]);
        assert (dut.stage_seq == expect_seq[0]);
        assert (dut.stage_route == expect_route[0]);
        assert (dut.stage_epoch == expect_epoch[0]);
        if (!expect_fill[0]) begin
          assert (dut.pointer_data == 16'(expect_slot[0]));
        end
      end
      assert (dut.response_valid == expect_release[1]);
      if (expect_release[1]) begin
        assert (dut.response_port == port_t'(expect_port[1]));
        assert (dut.response_fill == expect_fill[1]);
        assert (dut.response_seq == expect_seq[1]);
        assert (dut.response_route == expect_route[1]);
        assert (dut.response_epoch == expect_epoch[1]);
        if (!expect_fill[1]) begin
          assert (dut.response_slot == slot_t'(expect_slot[1]));
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert (port_busy[port] <= 1);
        assert (waiting[port] == ((event_release && event_port == port_index_t'(port))
                               || (expect_release[0] && expect_port[0] == port_index_t'(port))
                               || (expect_release[1] && expect_port[1] == port_index_t'(port))));
        if (request_valid[port]) begin
          assert (!waiting[port]);
          assert (32'(request_stream[port]) < NUM_STREAMS);
          assert (head_ready(stream_index_t'(request_stream[port]), port_index_t'(port)));
        end
      end

      // Strengthening: window, flush point and route of every held position
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if ((ref_held[stream] | ref_refused[stream]) != '0) begin
          assert (live(stream_index_t'(stream)));
        end
        for (int position = 0; position < WINDOW; position++) begin
          if (ref_held[stream][position] || ref_refused[stream][position]) begin
            assert (route_for(stream_index_t'(stream),
                              held_seq(stream_index_t'(stream), window_index_t'(position))).attached);
          end
        end
      end
      if (ref_flush_running) begin
        assert (seq_diff(ref_flush_point, ref_expected[stream_index_t'(ref_flush_stream)]) <= WINDOW
                || (armed && ref_flush_point == boundary
                    && active_route[stream_index_t'(ref_flush_stream)].attached
                    && !shadow_route[stream_index_t'(ref_flush_stream)].attached));
      end

      // A stream has at most one release between pick and answer, and is not
      // offered again before its answer
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        assert (in_flight[stream] <= 1);
        if (in_flight[stream] != 0) begin
          assert (live(stream_index_t'(stream)));
        end
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (releasable[port][stream]) begin
            assert (head_ready(stream_index_t'(stream), port_index_t'(port)));
            assert (in_flight[stream] == 0
                    || (request_valid[port] && stream_index_t'(request_stream[port])
                        == stream_index_t'(stream)));
          end
        end
      end
    end
  end
`endif


`else
  // Fixed settings and small sequence numbers keep the search short
  always_comb begin
    assume (arm_boundary == 32'd1);
    assume (due_lag == 5'd1 && timeout == 10'd1 && tick_prescaler == 16'd1);
    assume (record_read == '0);
    assume (table_route.dest == '0);
    for (int port = 0; port < NUM_PORTS; port++) begin
      assume (lookup_seq[port] < 32'd16);
      assume (lookup_slot[port] == slot_t'(port));
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (checks_on) begin
      cover (answer_valid[0] && !answer_fill[0]);
      cover (event_commit && event_no_slot && event_verdict == COMMIT_HELD);
      cover (event_release && refused_at(event_index, release_head));
      cover (commit_answer[0] && commit_result[0] == COMMIT_LATE);
      cover (commit_answer[1] && commit_result[1] == COMMIT_DUPLICATE);
      cover (commit_answer[0] && commit_result[0] == COMMIT_OVERRUN);
      cover (flush_bus.cmd_ack && !flush_bus.cmd_error);
      cover (retire_pulse);
    end
  end

endmodule
