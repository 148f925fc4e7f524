// =============================================================================
// tb_stream.sv : unit testbench of the reorder streams
// =============================================================================

module tb_stream;
  import cpr_pkg::*;
  import tb_stream_model_pkg::*;

  localparam int     NUM_PORTS       = 4;
  localparam int     NUM_STREAMS     = 64;
  localparam int     WINDOW          = 16;
  localparam int     SLOTS           = 256;
  localparam int     PRESCALER       = 64;
  localparam int     DECISION_SLACK  = 128;
  localparam int     COMMIT_BUDGET   = 6;
  localparam int     RELEASE_BUDGET  = 3;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  config_t        cfg;
  stream_events_t events;

  cpr_route_if #(.NUM_STREAMS(NUM_STREAMS))   route ();
  cpr_early_if                                early ();
  cpr_commit_if                               commit_bus  [NUM_PORTS] ();
  cpr_release_if #(.NUM_STREAMS(NUM_STREAMS)) release_bus [NUM_PORTS] ();
  cpr_flush_if                                flush ();

  cpr_stream #(
    .NUM_PORTS   (NUM_PORTS),
    .NUM_STREAMS (NUM_STREAMS),
    .WINDOW      (WINDOW)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg         (cfg),
    .route       (route),
    .early       (early),
    .commit      (commit_bus),
    .release_bus (release_bus),
    .flush       (flush),
    .events      (events)
  );

  // ---------------------------------------------------------------------------
  // Remap stand-in
  // ---------------------------------------------------------------------------
  route_t active_record [NUM_STREAMS];
  route_t shadow_record [NUM_STREAMS];
  logic   route_armed;
  seq_t   route_boundary;
  epoch_t route_epoch;
  logic   arm_pulse;
  logic   retire_pulse;
  logic   rebase_pulse;
  logic   g_valid;
  seq_t   g;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_route
    assign route.active_route[stream] = active_record[stream];
    assign route.shadow_route[stream] = shadow_record[stream];
  end

  assign route.armed        = route_armed;
  assign route.boundary     = route_boundary;
  assign route.epoch        = route_epoch;
  assign route.arm_pulse    = arm_pulse;
  assign route.retire_pulse = retire_pulse;
  assign route.rebase_pulse = rebase_pulse;
  assign route.g_valid      = g_valid;
  assign route.g            = g;

  // ---------------------------------------------------------------------------
  // Shared testbench state
  // ---------------------------------------------------------------------------
  typedef struct {
    int     stream;
    seq_t   seq;
    longint not_before;
    bit     stale;
    bit     no_slot;
  } commit_item_t;

  stream_model  model;
  int           test_errors;
  int           tests_passed;
  int           tests_failed;
  string        test_name;
  slot_t        free_slots    [$];
  commit_item_t commit_queue  [NUM_PORTS][$];
  stream_event  commit_wait   [NUM_PORTS][$];
  stream_event  release_wait  [NUM_PORTS][$];
  bit           egress_enable [NUM_PORTS];
  bit           egress_busy   [NUM_PORTS];
  bit           commit_busy   [NUM_PORTS];
  bit           auto_g;
  int           pulses_late;
  int           pulses_duplicate;
  int           pulses_overrun;
  int           pulses_flush_done;
  int           release_latency_max;
  int           release_latency_min;
  int           commit_results [NUM_PORTS][$];
  logic         commit_taken   [NUM_PORTS];
  logic         release_taken  [NUM_PORTS];
  logic         commit_active  [NUM_PORTS];
  logic         release_active [NUM_PORTS];
  bit           offer_in_reset;
  longint       last_touch     [NUM_STREAMS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_taken
    assign commit_taken[port]   = commit_bus[port].valid && commit_bus[port].ready;
    assign release_taken[port]  = release_bus[port].req_valid && release_bus[port].req_ready;
    assign commit_active[port]  = commit_bus[port].ready || commit_bus[port].rsp_valid;
    assign release_active[port] = release_bus[port].req_ready || release_bus[port].rsp_valid
                               || (|release_bus[port].releasable);
  end

  function automatic void fail(string message);
    test_errors++;
    $display("[%0d] ERROR %s: %s", cycle, test_name, message);
  endfunction

  function automatic route_t make_route(int stream, int port);
    route_t record;
    record.attached = 1'b1;
    record.source   = source_t'(stream % 16);
    record.group    = group_t'(stream);
    record.port     = port_t'(port);
    record.dest     = node_t'(16'h4000 + stream * 3 + port);
    return record;
  endfunction

  // G follows every header that reaches a commit, as the remap would
  function automatic void raise_g(seq_t seq);
    if (g_valid && (serial(seq, g) > 0)) begin
      g = seq;
      model.note_g(cycle, g);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Ingress models
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ingress
    stream_event current;
    bit          taken;

    initial begin
      taken                    = 1'b0;
      commit_bus[port].valid   = 1'b0;
      commit_bus[port].no_slot = 1'b0;
    end

    always @(negedge clk) begin
      if (!rst_n) begin
        commit_bus[port].valid  = offer_in_reset;
        commit_bus[port].stream = 6'd2;
        commit_bus[port].seq    = 32'h41;
        commit_bus[port].slot   = '0;
        commit_bus[port].epoch  = '0;
        commit_bus[port].no_slot = 1'b0;
        commit_busy[port]       = 1'b0;
        taken                   = 1'b0;
      end else begin
        if (offer_in_reset) begin
          commit_bus[port].valid = 1'b0;
        end
        if (taken) begin
          commit_bus[port].valid = 1'b0;
          commit_busy[port]      = 1'b0;
          taken                  = 1'b0;
        end
        // A commit without a slot takes none from the pool
        if (!commit_busy[port] && (commit_queue[port].size() > 0)
            && (commit_queue[port][0].not_before <= cycle)
            && (commit_queue[port][0].no_slot || (free_slots.size() > 0))) begin
          commit_item_t item;
          item           = commit_queue[port].pop_front();
          current        = new();
          current.kind   = EVENT_COMMIT;
          current.port   = port;
          current.stream = item.stream;
          current.seq    = item.seq;
          current.slot    = item.no_slot ? slot_t'(0) : free_slots.pop_front();
          current.stale   = item.stale;
          current.no_slot = item.no_slot;
          if (auto_g) begin
            raise_g(item.seq);
          end
          commit_bus[port].valid  = 1'b1;
          commit_bus[port].stream = stream_t'(item.stream);
          commit_bus[port].seq    = item.seq;
          commit_bus[port].slot   = current.slot;
          commit_bus[port].epoch  = route_epoch
                                  + epoch_t'(route_armed && !seq_before(item.seq, route_boundary))
                                  + epoch_t'(item.stale);
          commit_bus[port].no_slot = item.no_slot;
          commit_busy[port]       = 1'b1;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && commit_busy[port] && !taken && commit_bus[port].ready) begin
        current.cycle = cycle;
        current.key   = 2 * cycle;
        model.add(current);
        commit_wait[port].push_back(current);
        last_touch[current.stream] = cycle;
        taken = 1'b1;
      end
      if (rst_n && commit_bus[port].rsp_valid) begin
        if (commit_wait[port].size() == 0) begin
          fail($sformatf("commit response on input %0d with nothing outstanding", port));
        end else begin
          stream_event answered;
          answered        = commit_wait[port].pop_front();
          answered.result = commit_bus[port].rsp_result;
          answered.done   = 1'b1;
          commit_results[port].push_back(int'(answered.result));
          if ((answered.result != COMMIT_HELD) && !answered.no_slot) begin
            free_slots.push_back(answered.slot);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Egress models
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_egress
    stream_event current;
    bit          taken;
    int          pointer;

    initial begin
      taken                       = 1'b0;
      pointer                     = 0;
      release_bus[port].req_valid = 1'b0;
    end

    always @(negedge clk) begin
      if (!rst_n) begin
        release_bus[port].req_valid  = offer_in_reset;
        release_bus[port].req_stream = 6'd2;
        egress_busy[port]            = 1'b0;
        taken                        = 1'b0;
      end else begin
        if (offer_in_reset) begin
          release_bus[port].req_valid = 1'b0;
        end
        if (taken) begin
          release_bus[port].req_valid = 1'b0;
          egress_busy[port]           = 1'b0;
          taken                       = 1'b0;
        end
        // A new pick may go out in the cycle of the previous response
        if (!egress_busy[port] && egress_enable[port]
            && ((release_wait[port].size() == 0)
             || ((release_wait[port].size() == 1) && release_bus[port].rsp_valid))) begin
          for (int offset = 0; offset < NUM_STREAMS; offset++) begin
            int candidate;
            candidate = (pointer + offset) % NUM_STREAMS;
            if (!egress_busy[port] && release_bus[port].releasable[candidate]) begin
              release_bus[port].req_valid  = 1'b1;
              release_bus[port].req_stream = stream_t'(candidate);
              egress_busy[port]            = 1'b1;
              pointer                      = (candidate + 1) % NUM_STREAMS;
            end
          end
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && egress_busy[port] && !taken && release_bus[port].req_ready) begin
        current        = new();
        current.kind   = EVENT_RELEASE;
        current.cycle  = cycle;
        current.key    = 2 * cycle;
        current.port   = port;
        current.stream = int'(release_bus[port].req_stream);
        model.add(current);
        release_wait[port].push_back(current);
        last_touch[current.stream] = cycle;
        taken = 1'b1;
      end
      if (rst_n && release_bus[port].rsp_valid) begin
        if (release_wait[port].size() == 0) begin
          fail($sformatf("release response on output %0d with nothing outstanding", port));
        end else begin
          stream_event answered;
          int          latency;
          answered              = release_wait[port].pop_front();
          answered.fill         = release_bus[port].rsp_fill;
          answered.answer_slot  = release_bus[port].rsp_slot;
          answered.answer_seq   = release_bus[port].rsp_seq;
          answered.answer_route = release_bus[port].rsp_route;
          answered.answer_epoch = release_bus[port].rsp_epoch;
          answered.done         = 1'b1;
          latency               = int'(cycle - answered.cycle);
          if (latency > release_latency_max) begin
            release_latency_max = latency;
          end
          if (latency < release_latency_min) begin
            release_latency_min = latency;
          end
          if (!answered.fill) begin
            free_slots.push_back(answered.answer_slot);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Model ordering, event pulses and single-event check
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n) begin
      model.drain(2 * cycle - 1);
    end
  end

  always @(posedge clk) begin
    int taken_now;
    if (rst_n) begin
      pulses_late       += int'(events.late);
      pulses_duplicate  += int'(events.duplicate);
      pulses_overrun    += int'(events.overrun);
      pulses_flush_done += int'(events.flush_done);
      taken_now = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        taken_now += int'(commit_taken[port]) + int'(release_taken[port]);
      end
      if (taken_now > 1) begin
        fail($sformatf("%0d requests taken in one cycle", taken_now));
      end
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[%0d] ERROR watchdog expired in test %s", cycle, test_name);
      tests_failed++;
      $display("stream: %0d passed, %0d failed", tests_passed, tests_failed);
      $error("stream unit test stopped by the cycle watchdog");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Early check under random traffic
  // ---------------------------------------------------------------------------
  // An answer may lag the events still in the pipeline. Late and duplicate
  // stay so, which bounds the answer from both sides: a late or duplicate
  // answer must hold in any later state, and a pass is checked only for a
  // stream with no event close to the query.
  typedef struct {
    longint cycle;
    int     stream;
    seq_t   seq;
    bit     late;
    bit     duplicate;
  } probe_t;

  bit          random_early;
  int          early_checks;
  int unsigned probe_state;
  probe_t      probes [$];

  always @(negedge clk) begin
    if (rst_n && random_early) begin
      int stream;
      probe_state        = probe_state * 32'd22695477 + 32'd1;
      stream             = int'((probe_state >> 8) % 16);
      early.query_valid  = 1'b1;
      early.query_stream = stream_t'(stream);
      early.query_seq    = model.next_expected[stream] + 32'((probe_state >> 16) % 24) - 32'd4;
    end
  end

  always @(posedge clk) begin
    if (rst_n && random_early && early.query_valid) begin
      probe_t probe;
      probe.cycle     = cycle;
      probe.stream    = int'(early.query_stream);
      probe.seq       = early.query_seq;
      probe.late      = early.late;
      probe.duplicate = early.duplicate;
      probes.push_back(probe);
    end
  end

  always @(negedge clk) begin
    while ((probes.size() > 0) && rst_n
           && ((model.queue.size() == 0) || (model.queue[0].key >= 2 * probes[0].cycle - 1))) begin
      probe_t probe;
      int     answer;
      probe  = probes.pop_front();
      answer = model.early_answer(probe.stream, probe.seq, probe.cycle);
      early_checks++;
      if (probe.late && probe.duplicate) begin
        fail($sformatf("early check %0d/%0h both late and duplicate", probe.stream, probe.seq));
      end else if (probe.late && (answer != 1) && (answer != 3)) begin
        fail($sformatf("early check %0d/%0h late, rules give %0d", probe.stream, probe.seq, answer));
      end else if (probe.duplicate && (answer == 0)) begin
        fail($sformatf("early check %0d/%0h duplicate, rules give pass", probe.stream, probe.seq));
      end else if (!probe.late && !probe.duplicate && (answer != 0) && (answer != 3)
                   && (last_touch[probe.stream] < probe.cycle - 3)
                   && (model.last_cycle[probe.stream] < probe.cycle)) begin
        fail($sformatf("early check %0d/%0h passed, rules give %0d", probe.stream, probe.seq,
                       answer));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_g(seq_t value);
    @(negedge clk);
    g = value;
    model.note_g(cycle, value);
  endtask

  function automatic void queue_commit(int port, int stream, seq_t seq, longint not_before);
    commit_item_t item;
    item.stream     = stream;
    item.seq        = seq;
    item.not_before = not_before;
    item.stale      = 1'b0;
    item.no_slot    = 1'b0;
    commit_queue[port].push_back(item);
  endfunction

  // A packet dropped for want of a slot, committed without one
  function automatic void queue_no_slot_commit(int port, int stream, seq_t seq,
                                               longint not_before);
    commit_item_t item;
    item.stream     = stream;
    item.seq        = seq;
    item.not_before = not_before;
    item.stale      = 1'b0;
    item.no_slot    = 1'b1;
    commit_queue[port].push_back(item);
  endfunction

  // A commit whose lookup used an epoch other than the one now routing it
  function automatic void queue_stale_commit(int port, int stream, seq_t seq);
    commit_item_t item;
    item.stream     = stream;
    item.seq        = seq;
    item.not_before = 0;
    item.stale      = 1'b1;
    item.no_slot    = 1'b0;
    commit_queue[port].push_back(item);
  endfunction

  // Arm a commit of the shadow records as the remap does
  task automatic arm_commit(seq_t requested, output seq_t armed_boundary);
    bit          rebase;
    bit          any_attached;
    stream_event item;
    any_attached = 1'b0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      any_attached |= active_record[stream].attached;
    end
    rebase = !g_valid || !any_attached;
    @(negedge clk);
    if (rebase) begin
      armed_boundary = requested;
      g              = requested - 1'b1;
      g_valid        = 1'b1;
      rebase_pulse   = 1'b1;
      model.note_rebase(cycle, g);
    end else if (serial(requested, g) > 0) begin
      armed_boundary = requested;
    end else begin
      armed_boundary = g + 1'b1;
    end
    route_armed    = 1'b1;
    route_boundary = armed_boundary;
    arm_pulse      = 1'b1;
    item           = new();
    item.kind      = EVENT_ARM;
    item.cycle     = cycle;
    item.key       = 2 * cycle - 1;
    item.boundary  = armed_boundary;
    item.rebase    = rebase;
    item.routes    = new[NUM_STREAMS];
    foreach (item.routes[stream]) begin
      item.routes[stream] = shadow_record[stream];
    end
    item.done = 1'b1;
    model.add(item);
    @(negedge clk);
    arm_pulse    = 1'b0;
    rebase_pulse = 1'b0;
  endtask

  task automatic retire_commit(longint limit);
    stream_event item;
    longint      start;
    repeat (2) @(negedge clk);
    start = cycle;
    while (!route.retire_ready && (cycle - start < limit)) begin
      @(negedge clk);
    end
    if (!route.retire_ready) begin
      fail("retire_ready did not rise");
      return;
    end
    @(negedge clk);
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      active_record[stream] = shadow_record[stream];
    end
    route_armed  = 1'b0;
    route_epoch  = route_epoch + 1'b1;
    retire_pulse = 1'b1;
    item         = new();
    item.kind    = EVENT_RETIRE;
    item.cycle   = cycle;
    item.key     = 2 * cycle - 1;
    item.done    = 1'b1;
    model.add(item);
    @(negedge clk);
    retire_pulse = 1'b0;
  endtask

  task automatic commit_routes(seq_t requested);
    seq_t armed_boundary;
    arm_commit(requested, armed_boundary);
    retire_commit(100_000);
  endtask

  task automatic flush_command(int stream, output bit refused);
    stream_event item;
    longint      start;
    @(negedge clk);
    flush.cmd_valid  = 1'b1;
    flush.cmd_stream = stream_t'(stream);
    item             = new();
    item.kind        = EVENT_FLUSH;
    item.cycle       = cycle;
    item.key         = 2 * cycle + 3;
    item.stream      = stream;
    model.add(item);
    @(negedge clk);
    flush.cmd_valid = 1'b0;
    start           = cycle;
    while (!flush.cmd_ack && (cycle - start < 20)) begin
      @(posedge clk);
      if (flush.cmd_ack) begin
        item.refused      = flush.cmd_error;
        item.answer_point = dut.flush_point;
        item.done         = 1'b1;
      end
    end
    if (!item.done) begin
      fail($sformatf("flush of stream %0d not acknowledged", stream));
      item.done = 1'b1;
    end
    refused = item.refused;
  endtask

  // Drive one early query through a cycle and sample the answer
  task automatic early_probe(int stream, seq_t seq, output bit late, output bit duplicate);
    @(negedge clk);
    early.query_valid  = 1'b1;
    early.query_stream = stream_t'(stream);
    early.query_seq    = seq;
    @(posedge clk);
    late      = early.late;
    duplicate = early.duplicate;
  endtask

  task automatic early_idle();
    @(negedge clk);
    early.query_valid = 1'b0;
  endtask

  function automatic bit traffic_idle();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if ((commit_queue[port].size() > 0) || commit_busy[port] || (commit_wait[port].size() > 0)
          || egress_busy[port] || (release_wait[port].size() > 0)) begin
        return 1'b0;
      end
    end
    return model.idle();
  endfunction

  task automatic wait_idle(longint limit);
    longint start;
    start = cycle;
    while (!traffic_idle() && (cycle - start < limit)) begin
      @(negedge clk);
    end
    if (!traffic_idle()) begin
      fail("traffic did not settle");
    end
  endtask

  task automatic wait_head(int stream, seq_t target, longint limit);
    longint start;
    start = cycle;
    while ((serial(model.next_expected[stream], target) < 0) && (cycle - start < limit)) begin
      @(negedge clk);
    end
    if (serial(model.next_expected[stream], target) < 0) begin
      fail($sformatf("stream %0d head %0h did not reach %0h", stream,
                     model.next_expected[stream], target));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test frame
  // ---------------------------------------------------------------------------
  task automatic start_test(string name, int timeout_ticks, int lag);
    test_name   = name;
    test_errors = 0;
    rst_n       = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      commit_queue[port].delete();
      commit_wait[port].delete();
      release_wait[port].delete();
      commit_results[port].delete();
      egress_enable[port] = 1'b1;
    end
    free_slots.delete();
    for (int slot = 0; slot < SLOTS; slot++) begin
      free_slots.push_back(slot_t'(slot));
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      active_record[stream] = '0;
      shadow_record[stream] = '0;
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      last_touch[stream] = -1;
    end
    probes.delete();
    random_early       = 1'b0;
    early_checks       = 0;
    probe_state        = 32'd7;
    offer_in_reset     = 1'b0;
    route_armed        = 1'b0;
    route_boundary     = '0;
    route_epoch        = '0;
    arm_pulse          = 1'b0;
    retire_pulse       = 1'b0;
    rebase_pulse       = 1'b0;
    g_valid            = 1'b0;
    g                  = '0;
    auto_g             = 1'b1;
    early.query_valid  = 1'b0;
    early.query_stream = '0;
    early.query_seq    = '0;
    flush.cmd_valid    = 1'b0;
    flush.cmd_stream   = '0;
    cfg                = '0;
    cfg.size_code      = SIZE_256;
    cfg.version        = CFG_VERSION_RESET;
    cfg.tick_prescaler = 16'(PRESCALER);
    cfg.timeout        = 10'(timeout_ticks);
    cfg.due_lag        = 5'(lag);
    cfg.jump_limit     = 5'(lag);
    cfg.stream_cap     = CFG_STREAM_CAP_RESET;
    cfg.output_cap     = CFG_OUTPUT_CAP_RESET;
    model.reset();
    model.name          = name;
    model.lag           = lag;
    model.timeout_ticks = timeout_ticks;
    model.prescaler     = PRESCALER;
    repeat (4) @(negedge clk);
    pulses_late         = 0;
    pulses_duplicate    = 0;
    pulses_overrun      = 0;
    pulses_flush_done   = 0;
    release_latency_max = 0;
    release_latency_min = 1_000_000;
    rst_n               = 1'b1;
    @(negedge clk);
  endtask

  task automatic end_test();
    wait_idle(200_000);
    if (pulses_late != model.count_late) begin
      fail($sformatf("late pulses %0d, late answers %0d", pulses_late, model.count_late));
    end
    if (pulses_duplicate != model.count_duplicate) begin
      fail($sformatf("duplicate pulses %0d, duplicate answers %0d", pulses_duplicate,
                     model.count_duplicate));
    end
    if (pulses_overrun != model.count_overrun) begin
      fail($sformatf("overrun pulses %0d, overrun answers %0d", pulses_overrun,
                     model.count_overrun));
    end
    if (pulses_flush_done != model.flush_done_expected) begin
      fail($sformatf("flush done pulses %0d, expected %0d", pulses_flush_done,
                     model.flush_done_expected));
    end
    if ((test_errors == 0) && (model.errors == 0)) begin
      tests_passed++;
      $display("[%0d] PASS %s", cycle, test_name);
    end else begin
      tests_failed++;
      $display("[%0d] FAIL %s (%0d testbench and %0d model errors)", cycle, test_name,
               test_errors, model.errors);
    end
  endtask

  function automatic int total_fills(int first, int last);
    int total;
    total = 0;
    for (int stream = first; stream <= last; stream++) begin
      total += model.count_fill[stream];
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "tb_stream_tests.svh"

  initial begin
    model        = new(NUM_STREAMS, WINDOW);
    tests_passed = 0;
    tests_failed = 0;
    rst_n        = 1'b0;
    run_tests();
    $display("stream: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $error("stream unit test failed");
    end
    $finish;
  end

endmodule
