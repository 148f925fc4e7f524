// =============================================================================
// cpr_stream.sv : reorder streams, fills and releases
// =============================================================================

module cpr_stream
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS   = 4,
    parameter int NUM_STREAMS = 64,
    parameter int WINDOW      = 16
) (
    input logic    clk,
    input logic    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the tick, timeout and lag fields are used
    input config_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

           cpr_route_if.stream        route,
           cpr_early_if.stream        early,
           cpr_commit_if.stream_side  commit     [NUM_PORTS],
           cpr_release_if.stream_side release_bus[NUM_PORTS],
           cpr_flush_if.stream_side   flush,
    output stream_events_t            events
);

  localparam int STREAM_INDEX_BITS = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int WINDOW_BITS = (WINDOW > 1) ? $clog2(WINDOW) : 1;
  localparam int POINTER_DEPTH = NUM_STREAMS * WINDOW;
  localparam int POINTER_BITS = 16;
  localparam int REQUESTERS = 2 * NUM_PORTS;
  localparam int REQUESTER_BITS = $clog2(REQUESTERS);
  localparam int PORT_INDEX_BITS = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  typedef logic [STREAM_INDEX_BITS-1:0] stream_index_t;
  typedef logic [WINDOW_BITS-1:0] window_index_t;
  typedef logic [STREAM_INDEX_BITS+WINDOW_BITS-1:0] pointer_address_t;
  typedef logic [REQUESTER_BITS-1:0] requester_t;
  typedef logic [PORT_INDEX_BITS-1:0] port_index_t;

  // ---------------------------------------------------------------------------
  // Interface unpacking
  // ---------------------------------------------------------------------------
  logic                      commit_valid    [  NUM_PORTS];
  stream_t                   commit_stream   [  NUM_PORTS];
  seq_t                      commit_seq      [  NUM_PORTS];
  slot_t                     commit_slot     [  NUM_PORTS];
  epoch_t                    commit_epoch    [  NUM_PORTS];
  logic                      commit_no_slot  [  NUM_PORTS];
  logic                      release_valid   [  NUM_PORTS];
  stream_t                   release_stream  [  NUM_PORTS];
  logic    [NUM_STREAMS-1:0] active_attached;
  logic    [NUM_STREAMS-1:0] shadow_attached;
  port_t                     active_port     [NUM_STREAMS];
  port_t                     shadow_port     [NUM_STREAMS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_unpack_port
    assign commit_valid[port]   = commit[port].valid;
    assign commit_stream[port]  = commit[port].stream;
    assign commit_seq[port]     = commit[port].seq;
    assign commit_slot[port]    = commit[port].slot;
    assign commit_epoch[port]   = commit[port].epoch;
    assign commit_no_slot[port] = commit[port].no_slot;
    assign release_valid[port]  = release_bus[port].req_valid;
    assign release_stream[port] = release_bus[port].req_stream;
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_unpack_stream
    assign active_attached[stream] = route.active_route[stream].attached;
    assign shadow_attached[stream] = route.shadow_route[stream].attached;
    assign active_port[stream]     = route.active_route[stream].port;
    assign shadow_port[stream]     = route.shadow_route[stream].port;
  end

  // ---------------------------------------------------------------------------
  // Event arbitration
  // ---------------------------------------------------------------------------
  // Commits take requesters 0 to NUM_PORTS-1 and releases the rest, served
  // round-robin. A pending flush takes the next event slot on its own, so it
  // is ordered after every request taken up to its command cycle.
  logic                        flush_pending;
  stream_t                     flush_pending_stream;
  logic       [REQUESTERS-1:0] request;
  logic       [REQUESTERS-1:0] grant;
  logic                        grant_found;
  requester_t                  grant_index;
  requester_t                  round_robin;

  always_comb begin
    request = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      request[port]           = commit_valid[port];
      request[NUM_PORTS+port] = release_valid[port];
    end
    if (!rst_n || flush_pending) begin
      request = '0;
    end
  end

  always_comb begin
    requester_t candidate;
    grant       = '0;
    grant_found = 1'b0;
    grant_index = '0;
    for (int offset = 0; offset < REQUESTERS; offset++) begin
      if (int'(round_robin) + offset >= REQUESTERS) begin
        candidate = requester_t'(int'(round_robin) + offset - REQUESTERS);
      end else begin
        candidate = requester_t'(int'(round_robin) + offset);
      end
      if (!grant_found && request[candidate]) begin
        grant_found = 1'b1;
        grant_index = candidate;
      end
    end
    if (grant_found) begin
      grant[grant_index] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_robin <= '0;
    end else if (grant_found) begin
      round_robin <= (int'(grant_index) == REQUESTERS - 1) ? '0 : grant_index + 1'b1;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ready
    assign commit[port].ready          = grant[port];
    assign release_bus[port].req_ready = grant[NUM_PORTS+port];
  end

  // Flush command capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_pending        <= 1'b0;
      flush_pending_stream <= '0;
    end else if (flush.cmd_valid && !flush_pending) begin
      flush_pending        <= 1'b1;
      flush_pending_stream <= flush.cmd_stream;
    end else begin
      flush_pending <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Event register
  // ---------------------------------------------------------------------------
  logic        event_commit;
  logic        event_no_slot;
  logic        event_release;
  logic        event_flush;
  port_t       event_port;
  stream_t     event_stream;
  seq_t        event_seq;
  slot_t       event_slot;
  epoch_t      event_epoch;
  logic        event_stale;
  port_index_t grant_port;
  logic        grant_release;

  assign grant_release = grant_found && (int'(grant_index) >= NUM_PORTS);
  assign grant_port    = grant_release ? port_index_t'(int'(grant_index) - NUM_PORTS)
                                       : port_index_t'(grant_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_commit  <= 1'b0;
      event_no_slot <= 1'b0;
      event_release <= 1'b0;
      event_flush   <= 1'b0;
      event_port    <= '0;
      event_stream  <= '0;
    end else begin
      event_commit  <= grant_found && !grant_release;
      event_no_slot <= grant_found && !grant_release && commit_no_slot[grant_port];
      event_release <= grant_release;
      event_flush   <= flush_pending;
      event_port    <= port_t'(grant_port);
      if (flush_pending) begin
        event_stream <= flush_pending_stream;
      end else if (grant_release) begin
        event_stream <= release_stream[grant_port];
      end else if (grant_found) begin
        event_stream <= commit_stream[grant_port];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_found && !grant_release) begin
      event_seq   <= commit_seq[grant_port];
      event_slot  <= commit_slot[grant_port];
      event_epoch <= commit_epoch[grant_port];
    end
  end

  // A commit whose lookup used another epoch than the one that now routes its
  // sequence is late. Only a re-base can bring such a packet back into a
  // window, when its lookup came before the commit that detached its stream.
  assign event_stale = event_epoch != (route.epoch + epoch_t'(route.armed && !seq_before(
      event_seq, route.boundary
  )));

  // ---------------------------------------------------------------------------
  // Contexts, expiry and releasable heads
  // ---------------------------------------------------------------------------
  commit_result_e                   commit_result;
  logic                             release_fill;
  seq_t                             release_seq;
  logic                             flush_refused;
  logic                             flush_done;
  seq_t                             next_expected  [NUM_STREAMS];
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  logic           [     WINDOW-1:0] held           [NUM_STREAMS];
  logic           [     WINDOW-1:0] refused        [NUM_STREAMS];
  stream_t                          flush_stream;
  seq_t                             flush_point;
  seq_t                             gexp;
  logic           [NUM_STREAMS-1:0] past_boundary;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [NUM_STREAMS-1:0] head_held;
  logic           [NUM_STREAMS-1:0] head_refused;
  logic           [NUM_STREAMS-1:0] below_force;
  logic           [NUM_STREAMS-1:0] head_flush;
  logic                             flush_running;
  logic           [NUM_STREAMS-1:0] arm_reset;
  logic                             gexp_valid;
  seq_t                             gexp_minus_lag;
  logic           [NUM_STREAMS-1:0] expired;
  logic           [NUM_STREAMS-1:0] releasable     [  NUM_PORTS];
  logic           [NUM_STREAMS-1:0] blocked;
  logic           [NUM_STREAMS-1:0] touched;
  logic           [NUM_STREAMS-1:0] touched_delay;
  logic           [NUM_STREAMS-1:0] accepted;
  logic                             retire_ready;

  cpr_stream_context #(
      .NUM_STREAMS(NUM_STREAMS),
      .WINDOW     (WINDOW)
  ) u_context (
      .clk            (clk),
      .rst_n          (rst_n),
      .event_commit   (event_commit),
      .event_no_slot  (event_no_slot),
      .event_release  (event_release),
      .event_flush    (event_flush),
      .event_stream   (event_stream),
      .event_seq      (event_seq),
      .event_stale    (event_stale),
      .armed          (route.armed),
      .boundary       (route.boundary),
      .arm_pulse      (route.arm_pulse),
      .active_attached(active_attached),
      .shadow_attached(shadow_attached),
      .gexp_valid     (gexp_valid),
      .gexp_minus_lag (gexp_minus_lag),
      .query_valid    (early.query_valid && rst_n),
      .query_stream   (early.query_stream),
      .query_seq      (early.query_seq),
      .query_late     (early.late),
      .query_duplicate(early.duplicate),
      .commit_result  (commit_result),
      .release_fill   (release_fill),
      .release_seq    (release_seq),
      .flush_refused  (flush_refused),
      .flush_done     (flush_done),
      .next_expected  (next_expected),
      .held           (held),
      .refused        (refused),
      .head_held      (head_held),
      .head_refused   (head_refused),
      .below_force    (below_force),
      .head_flush     (head_flush),
      .flush_running  (flush_running),
      .flush_stream   (flush_stream),
      .flush_point    (flush_point),
      .arm_reset      (arm_reset)
  );

  cpr_stream_expiry #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_expiry (
      .clk           (clk),
      .rst_n         (rst_n),
      .tick_prescaler(cfg.tick_prescaler),
      .timeout       (cfg.timeout),
      .due_lag       (cfg.due_lag),
      .g_valid       (route.g_valid),
      .g             (route.g),
      .rebase_pulse  (route.rebase_pulse),
      .next_expected (next_expected),
      .gexp_valid    (gexp_valid),
      .gexp          (gexp),
      .gexp_minus_lag(gexp_minus_lag),
      .expired       (expired)
  );

  // A released head stays masked from the cycle its request is taken until
  // the registered expiry and boundary bits have seen the new head
  always_comb begin
    accepted = '0;
    if (grant_release) begin
      accepted[stream_index_t'(release_stream[grant_port])] = 1'b1;
    end
    touched = arm_reset;
    if (event_release) begin
      touched[stream_index_t'(event_stream)] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touched_delay <= '0;
    end else begin
      touched_delay <= touched;
    end
  end

  assign blocked = accepted | touched | touched_delay;

  cpr_stream_release #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_release (
      .clk            (clk),
      .rst_n          (rst_n),
      .armed          (route.armed),
      .boundary       (route.boundary),
      .active_attached(active_attached),
      .shadow_attached(shadow_attached),
      .active_port    (active_port),
      .shadow_port    (shadow_port),
      .next_expected  (next_expected),
      .head_held      (head_held),
      .head_refused   (head_refused),
      .below_force    (below_force),
      .head_flush     (head_flush),
      .expired        (expired),
      .blocked        (blocked),
      .past_boundary  (past_boundary),
      .releasable     (releasable),
      .retire_ready   (retire_ready)
  );

  // The registered check still shows the old commit in the retire cycle
  assign route.retire_ready = retire_ready && !route.retire_pulse;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_releasable
    assign release_bus[port].releasable = releasable[port];
  end

  // ---------------------------------------------------------------------------
  // Slot pointers
  // ---------------------------------------------------------------------------
  logic                                pointer_write;
  pointer_address_t                    pointer_write_address;
  logic                                pointer_read;
  pointer_address_t                    pointer_read_address;
  /* verilator lint_off UNUSEDSIGNAL */  // slot numbers use the low byte
  logic             [POINTER_BITS-1:0] pointer_data;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pointer_write         = event_commit && (commit_result == COMMIT_HELD);
  assign pointer_write_address = {stream_index_t'(event_stream), window_index_t'(event_seq)};
  assign pointer_read          = event_release && !release_fill;
  assign pointer_read_address  = {stream_index_t'(event_stream), window_index_t'(release_seq)};

  cpr_ram_1r1w #(
      .WIDTH(POINTER_BITS),
      .DEPTH(POINTER_DEPTH)
  ) u_pointers (
      .clk          (clk),
      .write_enable (pointer_write),
      .write_address(pointer_write_address),
      .write_data   (POINTER_BITS'(event_slot)),
      .read_enable  (pointer_read),
      .read_address (pointer_read_address),
      .read_data    (pointer_data)
  );

  // ---------------------------------------------------------------------------
  // Release responses
  // ---------------------------------------------------------------------------
  logic          stage_valid;
  port_t         stage_port;
  logic          stage_fill;
  seq_t          stage_seq;
  route_t        stage_route;
  epoch_t        stage_epoch;
  logic          response_valid;
  port_t         response_port;
  logic          response_fill;
  slot_t         response_slot;
  seq_t          response_seq;
  route_t        response_route;
  epoch_t        response_epoch;
  logic          release_shadow;
  stream_index_t event_index;

  assign event_index    = stream_index_t'(event_stream);
  assign release_shadow = route.armed && !seq_before(release_seq, route.boundary);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= event_release;
    end
  end

  always_ff @(posedge clk) begin
    if (event_release) begin
      stage_port <= event_port;
      stage_fill <= release_fill;
      stage_seq <= release_seq;
      stage_route <= release_shadow ? route.shadow_route[event_index]
                                    : route.active_route[event_index];
      stage_epoch <= route.epoch + epoch_t'(release_shadow);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
      response_port  <= '0;
      response_fill  <= 1'b0;
      response_slot  <= '0;
      response_seq   <= '0;
      response_route <= '0;
      response_epoch <= '0;
    end else begin
      response_valid <= stage_valid;
      if (stage_valid) begin
        response_port  <= stage_port;
        response_fill  <= stage_fill;
        response_slot  <= stage_fill ? '0 : slot_t'(pointer_data);
        response_seq   <= stage_seq;
        response_route <= stage_route;
        response_epoch <= stage_epoch;
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_response
    assign release_bus[port].rsp_valid = response_valid && (response_port == port_t'(port));
    assign release_bus[port].rsp_fill  = response_fill;
    assign release_bus[port].rsp_slot  = response_slot;
    assign release_bus[port].rsp_seq   = response_seq;
    assign release_bus[port].rsp_route = response_route;
    assign release_bus[port].rsp_epoch = response_epoch;
  end

  // ---------------------------------------------------------------------------
  // Commit responses and events
  // ---------------------------------------------------------------------------
  // A commit without a slot was counted as no slot by its input. It moves the
  // force point when it overruns, marks its position refused where it would
  // be held, and counts nothing here. It holds nothing, so the input is
  // answered as for a dropped packet. Its pointer write lands on the refused
  // position, which leaves as a fill and is never read.
  logic           commit_done;
  port_t          commit_port;
  commit_result_e commit_answer;
  commit_result_e commit_class;
  logic           commit_counted;

  assign commit_class = (event_no_slot && (commit_result == COMMIT_HELD)) ? COMMIT_LATE
                                                                           : commit_result;
  assign commit_counted = event_commit && !event_no_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_done     <= 1'b0;
      commit_port     <= '0;
      commit_answer   <= COMMIT_HELD;
      events          <= '0;
      flush.cmd_ack   <= 1'b0;
      flush.cmd_error <= 1'b0;
    end else begin
      commit_done       <= event_commit;
      commit_port       <= event_port;
      commit_answer     <= commit_class;
      events.late       <= commit_counted && (commit_result == COMMIT_LATE);
      events.duplicate  <= commit_counted && (commit_result == COMMIT_DUPLICATE);
      events.overrun    <= commit_counted && (commit_result == COMMIT_OVERRUN);
      events.flush_done <= flush_done;
      flush.cmd_ack     <= event_flush;
      flush.cmd_error   <= flush_refused;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_commit_response
    assign commit[port].rsp_valid  = commit_done && (commit_port == port_t'(port));
    assign commit[port].rsp_result = commit_answer;
  end

  assign flush.running = flush_running;

endmodule
