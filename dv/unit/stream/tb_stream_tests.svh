// =============================================================================
// tb_stream_tests.svh : directed tests of the reorder streams
// =============================================================================

  int unsigned random_state;
  bit          refused_scratch;
  seq_t        flush_pattern_seq [5] = '{32'hA00, 32'hA01, 32'hA03, 32'hA05, 32'hA01};

  function automatic int unsigned next_random();
    random_state = random_state * 32'd1664525 + 32'd1013904223;
    return random_state >> 8;
  endfunction

  task automatic expect_counts(int late, int duplicate, int overrun);
    if (model.count_late != late) begin
      fail($sformatf("%0d late, expected %0d", model.count_late, late));
    end
    if (model.count_duplicate != duplicate) begin
      fail($sformatf("%0d duplicates, expected %0d", model.count_duplicate, duplicate));
    end
    if (model.count_overrun != overrun) begin
      fail($sformatf("%0d overruns, expected %0d", model.count_overrun, overrun));
    end
  endtask

  task automatic expect_stream(int stream, int real_count, int fill_count);
    if (model.count_real[stream] != real_count) begin
      fail($sformatf("stream %0d sent %0d packets, expected %0d", stream,
                     model.count_real[stream], real_count));
    end
    if (model.count_fill[stream] != fill_count) begin
      fail($sformatf("stream %0d sent %0d fills, expected %0d", stream,
                     model.count_fill[stream], fill_count));
    end
  endtask

  function automatic int last_result(int port);
    if (commit_results[port].size() == 0) begin
      return -1;
    end
    return commit_results[port][$];
  endfunction

  // Poll the early check until a position reads late, and return that cycle
  task automatic find_decision(int stream, seq_t seq, longint limit, output longint decided);
    bit     late;
    bit     duplicate;
    longint start;
    start   = cycle;
    decided = -1;
    while (decided < 0 && (cycle - start < limit)) begin
      early_probe(stream, seq, late, duplicate);
      if (late) begin
        decided = cycle;
      end
    end
    early_idle();
    if (decided < 0) begin
      fail($sformatf("stream %0d seq %0h never decided", stream, seq));
    end
  endtask

  // ---------------------------------------------------------------------------
  // In-order packets on eight streams
  // ---------------------------------------------------------------------------
  task automatic test_in_order();
    start_test("in_order", 4, 4);
    for (int stream = 0; stream < 8; stream++) begin
      shadow_record[stream] = make_route(stream, stream % NUM_PORTS);
    end
    commit_routes(32'd100);
    for (int index = 0; index < 48; index++) begin
      for (int stream = 0; stream < 8; stream++) begin
        queue_commit((stream + index) % NUM_PORTS, stream, 32'd100 + 32'(index), 0);
      end
    end
    for (int stream = 0; stream < 8; stream++) begin
      wait_head(stream, 32'd148, 20_000);
    end
    wait_idle(10_000);
    for (int stream = 0; stream < 8; stream++) begin
      expect_stream(stream, 48, 0);
    end
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Packets displaced by up to three positions
  // ---------------------------------------------------------------------------
  task automatic test_displaced();
    seq_t order [8][64];
    start_test("displaced", 20, 4);
    random_state = 32'd11;
    for (int stream = 0; stream < 8; stream++) begin
      shadow_record[stream] = make_route(stream, (stream + 1) % NUM_PORTS);
      for (int index = 0; index < 64; index++) begin
        order[stream][index] = 32'd200 + 32'(index);
      end
      for (int block = 0; block < 64; block += 4) begin
        for (int index = 3; index > 0; index--) begin
          int   other;
          seq_t swap;
          other                        = int'(next_random() % 32'(index + 1));
          swap                         = order[stream][block+index];
          order[stream][block+index]   = order[stream][block+other];
          order[stream][block+other]   = swap;
        end
      end
    end
    commit_routes(32'd200);
    for (int index = 0; index < 64; index++) begin
      for (int stream = 0; stream < 8; stream++) begin
        queue_commit((stream + index) % NUM_PORTS, stream, order[stream][index], 0);
      end
    end
    for (int stream = 0; stream < 8; stream++) begin
      wait_head(stream, 32'd264, 20_000);
    end
    wait_idle(10_000);
    for (int stream = 0; stream < 8; stream++) begin
      expect_stream(stream, 64, 0);
    end
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Commit to releasable and release request to response
  // ---------------------------------------------------------------------------
  task automatic test_release_latency();
    int     worst_releasable;
    longint taken;
    start_test("release_latency", 4, 4);
    shadow_record[5] = make_route(5, 1);
    commit_routes(32'd1000);
    worst_releasable = 0;
    for (int index = 0; index < 8; index++) begin
      egress_enable[1] = 1'b0;
      queue_commit(index % NUM_PORTS, 5, 32'd1000 + 32'(index), 0);
      taken = -1;
      while (taken < 0) begin
        @(posedge clk);
        if (commit_taken[index % NUM_PORTS]) begin
          taken = cycle;
        end
      end
      while (!release_bus[1].releasable[5] && (cycle - taken < 50)) begin
        @(posedge clk);
      end
      if (!release_bus[1].releasable[5]) begin
        fail("held head never became releasable");
      end else if (int'(cycle - taken) > worst_releasable) begin
        worst_releasable = int'(cycle - taken);
      end
      @(negedge clk);
      egress_enable[1] = 1'b1;
      wait_head(5, 32'd1001 + 32'(index), 100);
    end
    wait_idle(1000);
    $display("[%0d] %s: commit to releasable %0d cycles, release %0d to %0d cycles", cycle,
             test_name, worst_releasable, release_latency_min, release_latency_max);
    if (worst_releasable > COMMIT_BUDGET) begin
      fail($sformatf("commit to releasable %0d cycles, budget %0d", worst_releasable,
                     COMMIT_BUDGET));
    end
    if (release_latency_max > RELEASE_BUDGET) begin
      fail($sformatf("release response after %0d cycles, budget %0d", release_latency_max,
                     RELEASE_BUDGET));
    end
    expect_stream(5, 8, 0);
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // A hole filled at its timeout, with arrivals on each side of the bounds
  // ---------------------------------------------------------------------------
  task automatic test_fill_at_expiry();
    longint due;
    longint decided;
    longint timeout_cycles;
    start_test("fill_at_expiry", 2, 4);
    timeout_cycles = 2 * PRESCALER;
    for (int stream = 0; stream < 3; stream++) begin
      shadow_record[stream] = make_route(stream, stream);
    end
    commit_routes(32'd5000);
    for (int index = 0; index < 3; index++) begin
      for (int stream = 0; stream < 3; stream++) begin
        queue_commit(stream, stream, 32'd5000 + 32'(index), 0);
      end
    end
    wait_idle(1000);
    set_g(32'd5007);
    due = cycle;
    queue_commit(1, 1, 32'd5003, due + timeout_cycles - 1);
    queue_commit(2, 2, 32'd5003, due + timeout_cycles + DECISION_SLACK + 1);
    find_decision(0, 32'd5003, 4 * timeout_cycles, decided);
    $display("[%0d] %s: decided %0d cycles after due, bounds %0d to %0d", cycle, test_name,
             decided - due, timeout_cycles, timeout_cycles + DECISION_SLACK);
    if ((decided - due < timeout_cycles) || (decided - due > timeout_cycles + DECISION_SLACK)) begin
      fail($sformatf("decision %0d cycles after due", decided - due));
    end
    wait_idle(2000);
    for (int stream = 0; stream < 3; stream++) begin
      wait_head(stream, 32'd5004, 1000);
    end
    if (last_result(1) != int'(COMMIT_HELD)) begin
      fail("arrival before the timeout was not held");
    end
    if (last_result(2) != int'(COMMIT_LATE)) begin
      fail("arrival after the decision bound was not late");
    end
    expect_stream(0, 3, 1);
    expect_stream(1, 4, 0);
    expect_stream(2, 3, 1);
    expect_counts(1, 0, 0);
    end_test();
  endtask

  // Commit one packet and wait for its answer
  task automatic commit_now(int port, int stream, seq_t seq, output int result);
    longint start;
    queue_commit(port, stream, seq, 0);
    start = cycle;
    while (((commit_queue[port].size() > 0) || commit_busy[port] || (commit_wait[port].size() > 0))
           && (cycle - start < 100)) begin
      @(negedge clk);
    end
    result = last_result(port);
  endtask

  task automatic expect_result(int result, commit_result_e expected, string what);
    if (result != int'(expected)) begin
      fail($sformatf("%s: answer %0d, expected %s", what, result, expected.name()));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Duplicate while the original is held, late after release
  // ---------------------------------------------------------------------------
  task automatic test_duplicate_late();
    int result;
    bit late;
    bit duplicate;
    start_test("duplicate_late", 8, 4);
    shadow_record[3] = make_route(3, 2);
    commit_routes(32'd300);
    egress_enable[2] = 1'b0;
    commit_now(0, 3, 32'd301, result);
    expect_result(result, COMMIT_HELD, "first copy of 301");
    commit_now(1, 3, 32'd301, result);
    expect_result(result, COMMIT_DUPLICATE, "second copy of 301");
    wait_cycles(4);
    early_probe(3, 32'd301, late, duplicate);
    if (late || !duplicate) begin
      fail($sformatf("early check of held 301: late %0d duplicate %0d", late, duplicate));
    end
    early_probe(3, 32'd299, late, duplicate);
    if (!late || duplicate) begin
      fail($sformatf("early check of 299: late %0d duplicate %0d", late, duplicate));
    end
    early_probe(3, 32'd300, late, duplicate);
    if (late || duplicate) begin
      fail($sformatf("early check of free 300: late %0d duplicate %0d", late, duplicate));
    end
    early_idle();
    commit_now(2, 3, 32'd300, result);
    expect_result(result, COMMIT_HELD, "300");
    @(negedge clk);
    egress_enable[2] = 1'b1;
    wait_head(3, 32'd302, 200);
    commit_now(3, 3, 32'd300, result);
    expect_result(result, COMMIT_LATE, "300 after its release");
    commit_now(0, 3, 32'd301, result);
    expect_result(result, COMMIT_LATE, "301 after its release");
    wait_idle(1000);
    expect_stream(3, 2, 0);
    expect_counts(2, 1, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // A commit looked up under another epoch is late
  // ---------------------------------------------------------------------------
  task automatic test_stale_epoch();
    int     result;
    longint start;
    start_test("stale_epoch", 8, 4);
    shadow_record[4] = make_route(4, 1);
    commit_routes(32'd700);
    egress_enable[1] = 1'b0;
    queue_stale_commit(0, 4, 32'd701);
    start = cycle;
    while (((commit_queue[0].size() > 0) || commit_busy[0] || (commit_wait[0].size() > 0))
           && (cycle - start < 100)) begin
      @(negedge clk);
    end
    expect_result(last_result(0), COMMIT_LATE, "701 looked up under another epoch");
    commit_now(1, 4, 32'd701, result);
    expect_result(result, COMMIT_HELD, "701 looked up under the routing epoch");
    commit_now(2, 4, 32'd700, result);
    expect_result(result, COMMIT_HELD, "700");
    @(negedge clk);
    egress_enable[1] = 1'b1;
    wait_head(4, 32'd702, 200);
    wait_idle(1000);
    expect_stream(4, 2, 0);
    expect_counts(1, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Overrun moves the force point, and the stream recovers
  // ---------------------------------------------------------------------------
  task automatic test_overrun();
    int     result;
    longint overrun_cycle;
    start_test("overrun", 50, 4);
    shadow_record[7] = make_route(7, 3);
    commit_routes(32'h1000);
    egress_enable[3] = 1'b0;
    for (int offset = 1; offset < WINDOW; offset++) begin
      queue_commit(offset % NUM_PORTS, 7, 32'h1000 + 32'(offset), 0);
    end
    wait_idle(1000);
    commit_now(0, 7, 32'h1000 + 32'(WINDOW), result);
    expect_result(result, COMMIT_OVERRUN, "first position past the window");
    commit_now(1, 7, 32'h1000 + 32'(WINDOW), result);
    expect_result(result, COMMIT_LATE, "position past the window and below the force point");
    commit_now(2, 7, 32'h1002 + 32'(WINDOW), result);
    expect_result(result, COMMIT_OVERRUN, "second overrun");
    commit_now(3, 7, 32'h1001 + 32'(WINDOW), result);
    expect_result(result, COMMIT_LATE, "position below the moved force point");
    @(negedge clk);
    egress_enable[3] = 1'b1;
    overrun_cycle    = cycle;
    wait_head(7, 32'h1003 + 32'(WINDOW), 200);
    $display("[%0d] %s: window emptied %0d cycles after the output resumed", cycle, test_name,
             cycle - overrun_cycle);
    for (int offset = 3; offset <= 6; offset++) begin
      queue_commit(offset % NUM_PORTS, 7, 32'h1000 + 32'(WINDOW + offset), 0);
    end
    wait_head(7, 32'h1007 + 32'(WINDOW), 200);
    wait_idle(1000);
    expect_stream(7, WINDOW - 1 + 4, 4);
    expect_counts(2, 0, 2);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // A hole on the 2^32 wrap
  // ---------------------------------------------------------------------------
  task automatic test_wrap();
    int result;
    start_test("wrap", 2, 4);
    shadow_record[9] = make_route(9, 1);
    commit_routes(32'hFFFF_FFFC);
    for (int offset = 0; offset < 8; offset++) begin
      if (offset != 3) begin
        queue_commit(offset % NUM_PORTS, 9, 32'hFFFF_FFFC + 32'(offset), 0);
      end
    end
    wait_head(9, 32'd4, 2000);
    commit_now(1, 9, 32'hFFFF_FFFD, result);
    expect_result(result, COMMIT_LATE, "FFFFFFFD after its release");
    commit_now(2, 9, 32'hFFFF_FFFF, result);
    expect_result(result, COMMIT_LATE, "FFFFFFFF after its fill");
    wait_idle(1000);
    expect_stream(9, 7, 1);
    expect_counts(2, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // A packet on each side of its fill decision
  // ---------------------------------------------------------------------------
  task automatic race_setup(output longint start, output longint due);
    shadow_record[0] = make_route(0, 0);
    start = cycle;
    commit_routes(32'h2000);
    for (int offset = 0; offset < 3; offset++) begin
      queue_commit(offset, 0, 32'h2000 + 32'(offset), 0);
    end
    while (cycle < start + 40) begin
      @(negedge clk);
    end
    set_g(32'h2007);
    due = cycle;
  endtask

  task automatic test_fill_race();
    longint start;
    longint due;
    longint decided;
    int     offset_of_decision;
    int     outcome [int];
    int     transitions;
    start_test("fill_race_probe", 1, 4);
    race_setup(start, due);
    find_decision(0, 32'h2003, 1000, decided);
    offset_of_decision = int'(decided - start);
    $display("[%0d] %s: decided %0d cycles after due", cycle, test_name, decided - due);
    wait_head(0, 32'h2004, 500);
    expect_stream(0, 3, 1);
    end_test();
    for (int offset = -4; offset <= 2; offset++) begin
      start_test($sformatf("fill_race_%0d", offset), 1, 4);
      race_setup(start, due);
      queue_commit(3, 0, 32'h2003, start + longint'(offset_of_decision + offset));
      wait_idle(1000);
      wait_head(0, 32'h2004, 500);
      outcome[offset] = last_result(3);
      if (outcome[offset] == int'(COMMIT_HELD)) begin
        expect_stream(0, 4, 0);
      end else begin
        expect_stream(0, 3, 1);
      end
      end_test();
    end
    start_test("fill_race_order", 1, 4);
    transitions = 0;
    for (int offset = -4; offset <= 2; offset++) begin
      commit_result_e answer;
      answer = commit_result_e'(outcome[offset]);
      $display("[%0d] %s: commit at decision %0d: %s", cycle, test_name, offset, answer.name());
      if ((outcome[offset] != int'(COMMIT_HELD)) && (outcome[offset] != int'(COMMIT_LATE))) begin
        fail("packet near its decision neither held nor late");
      end
      if ((offset > -4) && (outcome[offset] != outcome[offset-1])) begin
        transitions++;
        if (outcome[offset] != int'(COMMIT_LATE)) begin
          fail("a later packet was held after an earlier one was late");
        end
      end
    end
    if (outcome[-4] != int'(COMMIT_HELD) || outcome[2] != int'(COMMIT_LATE)) begin
      fail("the decision does not fall inside the swept cycles");
    end
    if (transitions != 1) begin
      fail($sformatf("%0d changes of outcome across the decision", transitions));
    end
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Hole expiry against the timeout at a given slice rate
  // ---------------------------------------------------------------------------
  task automatic test_expiry_timing(int timeout_ticks, int slice_cycles, string name);
    localparam int HOLES = 4;
    seq_t   base;
    seq_t   hole     [HOLES];
    longint due      [HOLES];
    longint timeout_cycles;
    longint earliest;
    longint latest;
    seq_t   last_slice;
    start_test(name, timeout_ticks, 4);
    timeout_cycles = longint'(timeout_ticks) * PRESCALER;
    base           = 32'h0003_0000;
    for (int stream = 0; stream < HOLES; stream++) begin
      shadow_record[stream] = make_route(stream, stream);
      hole[stream]          = base + 32'(4 + 3 * stream);
      due[stream]           = -1;
    end
    commit_routes(base);
    auto_g     = 1'b0;
    last_slice = hole[HOLES-1] + 32'd6;
    for (seq_t slice = base; slice != last_slice; slice++) begin
      int interval;
      interval = slice_cycles + ((slice_cycles > 64) ? 17 * int'(slice % 4) : 0);
      @(negedge clk);
      g = slice;
      model.note_g(cycle, slice);
      for (int stream = 0; stream < HOLES; stream++) begin
        if (slice == hole[stream] + 32'd4) begin
          due[stream] = cycle;
        end
        if (slice != hole[stream]) begin
          queue_commit(stream, stream, slice, 0);
        end
      end
      wait_cycles(interval - 1);
    end
    for (int stream = 0; stream < HOLES; stream++) begin
      wait_head(stream, last_slice, timeout_cycles + 4000);
    end
    wait_idle(10_000);
    earliest = 1 << 40;
    latest   = -1;
    for (int stream = 0; stream < HOLES; stream++) begin
      longint key;
      longint delay;
      key = model.held_key(stream, hole[stream]);
      if (!model.fill_cycle.exists(key)) begin
        fail($sformatf("hole %0h of stream %0d was not filled", hole[stream], stream));
        continue;
      end
      delay = model.fill_cycle[key] - due[stream];
      earliest = (delay < earliest) ? delay : earliest;
      latest   = (delay > latest) ? delay : latest;
      if ((delay < timeout_cycles) || (delay > timeout_cycles + DECISION_SLACK)) begin
        fail($sformatf("hole of stream %0d released %0d cycles after due, bounds %0d to %0d",
                       stream, delay, timeout_cycles, timeout_cycles + DECISION_SLACK));
      end
      expect_stream(stream, int'(last_slice - base) - 1, 1);
    end
    $display("[%0d] %s: fills released %0d to %0d cycles after due, timeout %0d cycles", cycle,
             test_name, earliest, latest, timeout_cycles);
    expect_counts(0, 0, 0);
    end_test();
  endtask


  // ---------------------------------------------------------------------------
  // Four holes on one output decided together
  // ---------------------------------------------------------------------------
  task automatic test_four_holes();
    localparam int FIRST = 10;
    longint due;
    longint rise [4];
    longint timeout_cycles;
    int     pending;
    start_test("four_holes", 2, 4);
    timeout_cycles = 2 * PRESCALER;
    for (int index = 0; index < 4; index++) begin
      shadow_record[FIRST+index] = make_route(FIRST + index, 2);
      rise[index]                = -1;
    end
    commit_routes(32'h500);
    for (int offset = 0; offset < 5; offset++) begin
      for (int index = 0; index < 4; index++) begin
        if (offset != 2) begin
          queue_commit(index, FIRST + index, 32'h500 + 32'(offset), 0);
        end
      end
    end
    wait_idle(1000);
    egress_enable[2] = 1'b0;
    set_g(32'h506);
    due     = cycle;
    pending = 4;
    while ((pending > 0) && (cycle - due < 4 * timeout_cycles)) begin
      @(posedge clk);
      for (int index = 0; index < 4; index++) begin
        if ((rise[index] < 0) && release_bus[2].releasable[FIRST+index]) begin
          rise[index] = cycle;
          pending--;
        end
      end
    end
    for (int index = 0; index < 4; index++) begin
      $display("[%0d] %s: stream %0d releasable %0d cycles after due", cycle, test_name,
               FIRST + index, rise[index] - due);
      if ((rise[index] < 0) || (rise[index] - due < timeout_cycles)
          || (rise[index] - due > timeout_cycles + DECISION_SLACK)) begin
        fail($sformatf("stream %0d hole decided outside its bounds", FIRST + index));
      end
      if (rise[index] != rise[0]) begin
        fail("holes that expire together were not decided together");
      end
    end
    @(negedge clk);
    egress_enable[2] = 1'b1;
    for (int index = 0; index < 4; index++) begin
      wait_head(FIRST + index, 32'h505, 500);
      expect_stream(FIRST + index, 4, 1);
    end
    wait_idle(1000);
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Two holes in a row, the second due two timeouts after the first
  // ---------------------------------------------------------------------------
  task automatic test_consecutive_holes();
    longint timeout_cycles;
    start_test("consecutive_holes", 2, 4);
    timeout_cycles = 2 * PRESCALER;
    shadow_record[14] = make_route(14, 0);
    commit_routes(32'h600);
    auto_g = 1'b0;
    queue_commit(0, 14, 32'h600, 0);
    queue_commit(1, 14, 32'h601, 0);
    wait_idle(1000);
    set_g(32'h606);
    wait_cycles(int'(3 * timeout_cycles));
    set_g(32'h607);
    wait_head(14, 32'h604, 6 * timeout_cycles);
    queue_commit(2, 14, 32'h604, 0);
    wait_head(14, 32'h605, 100);
    wait_idle(1000);
    expect_stream(14, 3, 2);
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Output stalled far past the window, then drained
  // ---------------------------------------------------------------------------
  task automatic test_stall_recovery();
    localparam int STALLED = 100;
    localparam int AFTER   = 28;
    start_test("stall_recovery", 20, 4);
    shadow_record[20] = make_route(20, 1);
    commit_routes(32'h700);
    egress_enable[1] = 1'b0;
    for (int index = 0; index < STALLED; index++) begin
      queue_commit(index % NUM_PORTS, 20, 32'h700 + 32'(index), cycle + 40 * index);
    end
    wait_idle(40 * STALLED + 1000);
    wait_cycles(2000);
    @(negedge clk);
    egress_enable[1] = 1'b1;
    wait_head(20, 32'h700 + 32'(STALLED), 2000);
    for (int index = 0; index < AFTER; index++) begin
      queue_commit(index % NUM_PORTS, 20, 32'h700 + 32'(STALLED + index), cycle + 40 * index);
    end
    wait_head(20, 32'h700 + 32'(STALLED + AFTER), 40 * AFTER + 1000);
    wait_idle(1000);
    expect_stream(20, WINDOW + AFTER, STALLED - WINDOW);
    expect_counts(0, 0, STALLED - WINDOW);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // One lost packet with a timeout longer than the window
  // ---------------------------------------------------------------------------
  task automatic test_lost_packet();
    localparam int PACKETS = 64;
    localparam int LOST    = 5;
    start_test("lost_packet", 200, 4);
    shadow_record[21] = make_route(21, 0);
    commit_routes(32'h900);
    for (int index = 0; index < PACKETS; index++) begin
      if (index != LOST) begin
        queue_commit(index % NUM_PORTS, 21, 32'h900 + 32'(index), cycle + 40 * index);
      end
    end
    wait_head(21, 32'h900 + 32'(PACKETS), 40 * PACKETS + 1000);
    wait_idle(1000);
    expect_stream(21, PACKETS - 2, 2);
    expect_counts(0, 0, 1);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Flush under traffic
  // ---------------------------------------------------------------------------
  task automatic test_flush_traffic();
    bit refused;
    int result;
    start_test("flush_traffic", 200, 4);
    shadow_record[30] = make_route(30, 3);
    shadow_record[31] = make_route(31, 2);
    commit_routes(32'hA00);
    for (int index = 0; index < 40; index++) begin
      queue_commit(3, 31, 32'hA00 + 32'(index), cycle + 7 * index);
    end
    egress_enable[3] = 1'b0;
    foreach (flush_pattern_seq[index]) begin
      queue_commit(index % 3, 30, flush_pattern_seq[index], 0);
    end
    wait_cycles(20);
    flush_command(30, refused);
    if (refused) begin
      fail("flush of an attached stream refused");
    end
    flush_command(31, refused);
    if (!refused) begin
      fail("second flush accepted while one runs");
    end
    commit_now(0, 30, 32'hA04, result);
    expect_result(result, COMMIT_LATE, "hole below the flush point");
    commit_now(1, 30, 32'hA07, result);
    expect_result(result, COMMIT_HELD, "packet past the flush point");
    commit_now(2, 30, 32'hA03, result);
    expect_result(result, COMMIT_DUPLICATE, "held packet below the flush point");
    @(negedge clk);
    egress_enable[3] = 1'b1;
    wait_head(30, 32'hA06, 500);
    wait_cycles(50);
    if (model.next_expected[30] != 32'hA06) begin
      fail("flush ran past its point");
    end
    commit_now(1, 30, 32'hA06, result);
    expect_result(result, COMMIT_HELD, "first position after the flush");
    wait_head(30, 32'hA08, 500);
    wait_head(31, 32'hA28, 2000);
    wait_idle(1000);
    expect_stream(30, 6, 2);
    expect_stream(31, 40, 0);
    expect_counts(1, 2, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Flush of detached, detaching and attaching streams
  // ---------------------------------------------------------------------------
  task automatic test_flush_detached();
    bit   refused;
    int   result;
    seq_t armed_boundary;
    start_test("flush_detached", 200, 4);
    shadow_record[40] = make_route(40, 0);
    commit_routes(32'hB00);
    flush_command(41, refused);
    if (!refused) begin
      fail("flush of a detached stream accepted");
    end
    queue_commit(0, 40, 32'hB01, 0);
    wait_idle(1000);
    shadow_record[40] = '0;
    shadow_record[42] = make_route(42, 1);
    arm_commit(32'hB05, armed_boundary);
    if (armed_boundary != 32'hB05) begin
      fail("boundary of the detaching commit");
    end
    wait_cycles(20);
    if (route.retire_ready) begin
      fail("retire_ready with a detaching stream below the boundary");
    end
    flush_command(40, refused);
    if (refused) begin
      fail("flush of a detaching stream refused");
    end
    wait_head(40, 32'hB05, 500);
    flush_command(42, refused);
    if (refused) begin
      fail("flush of an attaching stream refused");
    end
    retire_commit(1000);
    flush_command(40, refused);
    if (!refused) begin
      fail("flush of a detached stream accepted after retirement");
    end
    commit_now(2, 40, 32'hB04, result);
    expect_result(result, COMMIT_LATE, "commit for a stream detached since its lookup");
    wait_idle(1000);
    expect_stream(40, 1, 4);
    expect_counts(1, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Flush step around the arm of a commit
  // ---------------------------------------------------------------------------
  // The flush command goes out at cycle c and takes its step at c + 2. The arm
  // pulse is placed at c + 2 + offset, so offset 0 puts both in one cycle.
  task automatic flush_near_arm(int stream, int offset, seq_t requested, output bit refused,
                                output seq_t armed_boundary);
    fork
      flush_command(stream, refused);
      begin
        wait_cycles(2 + offset);
        arm_commit(requested, armed_boundary);
      end
    join
  endtask

  task automatic test_flush_meets_arm(bit attaching, int offset);
    localparam int DETACHING = 44;
    localparam int ATTACHING = 45;
    localparam int OTHER = 46;
    bit    refused;
    bit    expect_refused;
    int    stream;
    int    result;
    seq_t  armed_boundary;
    seq_t  point;
    seq_t  held_seq[3] = '{32'hE03, 32'hE05, 32'hE06};
    string timing;
    if (offset == 0) begin
      timing = "same";
    end else if (offset < 0) begin
      timing = $sformatf("arm_before%0d", -offset);
    end else begin
      timing = $sformatf("arm_after%0d", offset);
    end
    start_test({"flush_meets_arm_", attaching ? "attaching_" : "detaching_", timing}, 1000, 4);
    stream                   = attaching ? ATTACHING : DETACHING;
    shadow_record[DETACHING] = make_route(DETACHING, 0);
    shadow_record[OTHER]     = make_route(OTHER, 2);
    commit_routes(32'hE00);

    // Head at E02 with E03, E05 and E06 held
    queue_commit(0, DETACHING, 32'hE00, 0);
    queue_commit(1, DETACHING, 32'hE01, 0);
    foreach (held_seq[index]) begin
      queue_commit(index % NUM_PORTS, DETACHING, held_seq[index], 0);
    end
    queue_commit(3, OTHER, 32'hE00, 0);
    wait_idle(1000);
    if (model.next_expected[DETACHING] != 32'hE02) begin
      fail("head of the detaching stream did not stop at its hole");
    end

    // Detach one stream and attach another with the flush step near the arm
    shadow_record[DETACHING] = '0;
    shadow_record[ATTACHING] = make_route(ATTACHING, 1);
    flush_near_arm(stream, offset, 32'hE0C, refused, armed_boundary);
    if (armed_boundary != 32'hE0C) begin
      fail("boundary of the commit");
    end
    expect_refused = attaching && (offset > 0);
    if (refused != expect_refused) begin
      fail($sformatf("flush %s", refused ? "refused" : "accepted"));
    end
    wait_idle(1000);
    wait_cycles(50);
    wait_idle(1000);

    // The model's flush point fixes where the head stops and what was filled
    if (model.flush_running) begin
      fail("flush still running");
    end
    if (attaching) begin
      if (!expect_refused && (model.last_flush_point != armed_boundary)) begin
        fail($sformatf("model flush point %0h, expected the boundary", model.last_flush_point));
      end
      if (model.next_expected[ATTACHING] != armed_boundary) begin
        fail("attached stream does not start at the boundary");
      end
      commit_now(1, ATTACHING, armed_boundary, result);
      expect_result(result, COMMIT_HELD, "first position of the attached stream");
      commit_now(2, ATTACHING, armed_boundary + 1'b1, result);
      expect_result(result, COMMIT_HELD, "second position of the attached stream");
      wait_head(ATTACHING, armed_boundary + 32'd2, 500);
      wait_idle(1000);
      expect_stream(ATTACHING, 2, 0);
      expect_stream(DETACHING, 2, 0);
    end else begin
      point = (offset > 0) ? 32'hE07 : armed_boundary;
      if (model.last_flush_point != point) begin
        fail($sformatf("model flush point %0h, expected %0h", model.last_flush_point, point));
      end
      if (model.next_expected[DETACHING] != point) begin
        fail($sformatf("detaching head at %0h after the flush, expected %0h",
                       model.next_expected[DETACHING], point));
      end
      expect_stream(DETACHING, 2 + $size(held_seq), int'(point - 32'hE02) - $size(held_seq));
    end
    expect_stream(OTHER, 1, 0);
    if (pulses_flush_done != (expect_refused ? 0 : 1)) begin
      fail($sformatf("%0d flush done pulses", pulses_flush_done));
    end
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // A boundary inside the window with a route switch
  // ---------------------------------------------------------------------------
  task automatic test_boundary_switch();
    seq_t armed_boundary;
    start_test("boundary_switch", 200, 4);
    shadow_record[50] = make_route(50, 0);
    shadow_record[51] = make_route(51, 1);
    commit_routes(32'hC00);
    for (int offset = 0; offset < 6; offset++) begin
      queue_commit(offset % NUM_PORTS, 50, 32'hC00 + 32'(offset), 0);
      queue_commit((offset + 1) % NUM_PORTS, 51, 32'hC00 + 32'(offset), 0);
    end
    wait_head(50, 32'hC06, 500);
    wait_head(51, 32'hC06, 500);
    egress_enable[0] = 1'b0;
    egress_enable[1] = 1'b0;
    queue_commit(0, 50, 32'hC06, 0);
    queue_commit(1, 50, 32'hC07, 0);
    queue_commit(2, 51, 32'hC06, 0);
    wait_idle(1000);
    shadow_record[50]      = make_route(50, 2);
    shadow_record[50].dest = 16'h7777;
    shadow_record[51]      = '0;
    shadow_record[52]      = make_route(52, 3);
    arm_commit(32'hC0A, armed_boundary);
    for (int offset = 8; offset < 10; offset++) begin
      queue_commit(offset % NUM_PORTS, 50, 32'hC00 + 32'(offset), 0);
    end
    queue_commit(3, 51, 32'hC07, 0);
    for (int offset = 10; offset < 14; offset++) begin
      queue_commit(offset % NUM_PORTS, 50, 32'hC00 + 32'(offset), 0);
      queue_commit((offset + 2) % NUM_PORTS, 52, 32'hC00 + 32'(offset), 0);
    end
    wait_idle(1000);
    if (route.retire_ready) begin
      fail("retire_ready before the heads reached the boundary");
    end
    @(negedge clk);
    egress_enable[0] = 1'b1;
    egress_enable[1] = 1'b1;
    flush_command(51, refused_scratch);
    retire_commit(2000);
    queue_commit(0, 50, 32'hC0E, 0);
    queue_commit(1, 52, 32'hC0E, 0);
    wait_head(50, 32'hC0F, 1000);
    wait_head(52, 32'hC0F, 1000);
    wait_head(51, 32'hC0A, 1000);
    wait_idle(1000);
    expect_stream(50, 15, 0);
    expect_stream(51, 8, 2);
    expect_stream(52, 5, 0);
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Back-to-back events on one stream, and the sustained event rate
  // ---------------------------------------------------------------------------
  task automatic test_back_to_back();
    localparam int BURSTS = 50;
    start_test("back_to_back", 200, 4);
    shadow_record[60] = make_route(60, 0);
    commit_routes(32'hD00);
    for (int burst = 0; burst < BURSTS; burst++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        queue_commit(port, 60, 32'hD00 + 32'(4 * burst + 3 - port), cycle + 20 * burst);
      end
    end
    wait_head(60, 32'hD00 + 32'(4 * BURSTS), 20 * BURSTS + 1000);
    wait_idle(1000);
    expect_stream(60, 4 * BURSTS, 0);
    expect_counts(0, 0, 0);
    end_test();
  endtask

  task automatic test_event_rate();
    localparam int ROUNDS = 100;
    longint first;
    longint offered_end;
    start_test("event_rate", 200, 4);
    for (int stream = 0; stream < 4; stream++) begin
      shadow_record[56+stream] = make_route(56 + stream, stream);
    end
    commit_routes(32'hE00);
    first = cycle + 10;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        queue_commit(port, 56 + port, 32'hE00 + 32'(round), first + 9 * round);
      end
    end
    offered_end = first + 9 * ROUNDS;
    for (int stream = 0; stream < 4; stream++) begin
      wait_head(56 + stream, 32'hE00 + 32'(ROUNDS), 9 * ROUNDS + 1000);
    end
    $display("[%0d] %s: %0d commits and %0d releases offered over %0d cycles, done %0d cycles after the last offer",
             cycle, test_name, 4 * ROUNDS, 4 * ROUNDS, 9 * ROUNDS, cycle - offered_end);
    if (cycle - offered_end > 20) begin
      fail("the stream pipeline fell behind 4 commits and 4 releases per 9 cycles");
    end
    wait_idle(1000);
    for (int stream = 0; stream < 4; stream++) begin
      expect_stream(56 + stream, ROUNDS, 0);
    end
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Re-base to a lower count
  // ---------------------------------------------------------------------------
  task automatic test_rebase_lower();
    bit   refused;
    bit   late;
    bit   duplicate;
    seq_t armed_boundary;
    start_test("rebase_lower", 2, 4);
    shadow_record[5] = make_route(5, 0);
    commit_routes(32'h10_0000);
    for (int offset = 0; offset < 32; offset++) begin
      if ((offset % 7) != 3) begin
        queue_commit(offset % NUM_PORTS, 5, 32'h10_0000 + 32'(offset), 0);
      end
    end
    wait_head(5, 32'h10_001C, 2000);
    shadow_record[5] = '0;
    arm_commit(32'h10_0030, armed_boundary);
    flush_command(5, refused);
    retire_commit(2000);
    shadow_record[6] = make_route(6, 1);
    arm_commit(32'h500, armed_boundary);
    if ((armed_boundary != 32'h500) || (g != 32'h4FF)) begin
      fail("re-base did not take the requested count");
    end
    retire_commit(1000);
    early_probe(6, 32'h505, late, duplicate);
    early_idle();
    if (late || duplicate) begin
      fail("new position read as decided right after the re-base");
    end
    for (int offset = 0; offset < 16; offset++) begin
      if (offset != 3) begin
        queue_commit(offset % NUM_PORTS, 6, 32'h500 + 32'(offset), 0);
      end
    end
    wait_head(6, 32'h503, 500);
    wait_cycles(20);
    if (model.next_expected[6] != 32'h503) begin
      fail("hole after the re-base filled before its timeout");
    end
    set_g(32'h520);
    wait_head(6, 32'h510, 2000);
    wait_idle(1000);
    expect_stream(6, 15, 1);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Timeout raised after a fill decision
  // ---------------------------------------------------------------------------
  task automatic test_timeout_change();
    int result;
    start_test("timeout_change", 2, 4);
    shadow_record[15] = make_route(15, 1);
    commit_routes(32'h800);
    auto_g           = 1'b0;
    egress_enable[1] = 1'b0;
    for (int step = 0; step < 30; step++) begin
      set_g(32'h800 + 32'(step));
      wait_cycles(PRESCALER - 1);
    end
    @(negedge clk);
    cfg.timeout = 10'd20;
    model.change_timeout(cycle, 20);
    wait_cycles(4 * PRESCALER);
    commit_now(1, 15, 32'h80F, result);
    expect_result(result, COMMIT_LATE, "position decided before the timeout change");
    @(negedge clk);
    egress_enable[1] = 1'b1;
    wait_head(15, 32'h81A, 40 * PRESCALER);
    wait_idle(1000);
    expect_stream(15, 0, 26);
    expect_counts(1, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid traffic
  // ---------------------------------------------------------------------------
  task automatic test_reset_traffic();
    bit refused;
    bit quiet;
    start_test("reset_traffic", 4, 4);
    shadow_record[2] = make_route(2, 2);
    commit_routes(32'h40);
    for (int index = 0; index < 40; index++) begin
      queue_commit(index % NUM_PORTS, 2, 32'h40 + 32'(index), 0);
    end
    wait_cycles(25);
    @(negedge clk);
    rst_n = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      commit_queue[port].delete();
      commit_wait[port].delete();
      release_wait[port].delete();
    end
    model.queue.delete();
    offer_in_reset   = 1'b1;
    flush.cmd_valid  = 1'b1;
    flush.cmd_stream = 6'd2;
    quiet            = 1'b1;
    @(posedge clk);
    repeat (4) begin
      @(posedge clk);
      for (int port = 0; port < NUM_PORTS; port++) begin
        quiet &= !commit_active[port] && !release_active[port];
      end
      quiet &= !flush.cmd_ack && !flush.running && !route.retire_ready && (events == '0);
      quiet &= !early.late && !early.duplicate;
    end
    if (!quiet) begin
      fail("an output was active in reset");
    end
    @(negedge clk);
    flush.cmd_valid = 1'b0;
    offer_in_reset  = 1'b0;
    end_test_quietly();
    start_test("reset_first_cycle", 4, 4);
    flush_command(2, refused);
    if (!refused) begin
      fail("flush in the first cycle after reset accepted for a detached stream");
    end
    shadow_record[2] = make_route(2, 2);
    commit_routes(32'h40);
    for (int index = 0; index < 20; index++) begin
      queue_commit(index % NUM_PORTS, 2, 32'h40 + 32'(index), 0);
    end
    wait_head(2, 32'h54, 1000);
    wait_idle(1000);
    expect_stream(2, 20, 0);
    end_test();
  endtask

  task automatic end_test_quietly();
    if (test_errors == 0) begin
      tests_passed++;
      $display("[%0d] PASS %s", cycle, test_name);
    end else begin
      tests_failed++;
      $display("[%0d] FAIL %s (%0d testbench errors)", cycle, test_name, test_errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic with losses, copies, flushes, stalls and early checks
  // ---------------------------------------------------------------------------
  task automatic test_random();
    localparam int STREAMS = 16;
    localparam int PACKETS = 120;
    seq_t last_seq;
    start_test("random", 6, 4);
    random_state = 32'd2024;
    for (int stream = 0; stream < STREAMS; stream++) begin
      shadow_record[stream] = make_route(stream, int'(next_random() % NUM_PORTS));
    end
    commit_routes(32'hF000);
    random_early = 1'b1;
    for (int index = 0; index < PACKETS; index++) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        int   roll;
        int   shift;
        seq_t seq;
        roll  = int'(next_random() % 100);
        shift = int'(next_random() % 4);
        seq   = 32'hF000 + 32'(index);
        if (roll < 3) begin
          continue;
        end
        queue_commit(int'(next_random() % NUM_PORTS), stream, seq,
                     cycle + 30 * index + 8 * shift);
        if (roll > 96) begin
          queue_commit(int'(next_random() % NUM_PORTS), stream, seq,
                       cycle + 30 * index + 40 + int'(next_random() % 300));
        end
      end
    end
    last_seq = 32'hF000 + 32'(PACKETS);
    for (int step = 0; step < 60; step++) begin
      int choice;
      wait_cycles(60);
      choice = int'(next_random() % 10);
      if (choice < 2) begin
        int port;
        port = int'(next_random() % NUM_PORTS);
        @(negedge clk);
        egress_enable[port] = 1'b0;
        fork
          begin
            automatic int stalled = port;
            wait_cycles(100 + int'(next_random() % 400));
            egress_enable[stalled] = 1'b1;
          end
        join_none
      end else if (choice < 4) begin
        bit refused;
        flush_command(int'(next_random() % (STREAMS + 2)), refused);
      end
    end
    wait_cycles(1500);
    for (int port = 0; port < NUM_PORTS; port++) begin
      egress_enable[port] = 1'b1;
    end
    wait_idle(20_000);
    set_g(last_seq + 32'd8);
    for (int stream = 0; stream < STREAMS; stream++) begin
      wait_head(stream, last_seq, 20_000);
    end
    random_early = 1'b0;
    wait_idle(2000);
    $display("[%0d] %s: %0d held, %0d late, %0d duplicate, %0d overrun, %0d early checks, %0d decisions seen",
             cycle, test_name, model.count_held, model.count_late, model.count_duplicate,
             model.count_overrun, early_checks, model.ambiguous_resolved);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Stale expiry after a release, with and without a route switch
  // ---------------------------------------------------------------------------
  task automatic test_release_mask(bit switch_route, string name);
    seq_t armed_boundary;
    int   result;
    start_test(name, 1, 1);
    shadow_record[33] = make_route(33, 0);
    commit_routes(32'h3000);
    auto_g = 1'b0;
    if (switch_route) begin
      shadow_record[33] = make_route(33, 1);
    end
    arm_commit(32'h3002, armed_boundary);
    set_g(32'h3001);
    wait_head(33, 32'h3001, 8 * PRESCALER);
    set_g(32'h3002);
    wait_head(33, 32'h3002, 8 * PRESCALER);
    wait_cycles(6 * PRESCALER);
    if (model.next_expected[33] != 32'h3002) begin
      fail("position 3002 left before it was due");
    end
    commit_now(2, 33, 32'h3002, result);
    expect_result(result, COMMIT_HELD, "packet for the head after two fills");
    wait_head(33, 32'h3003, 200);
    retire_commit(1000);
    wait_idle(1000);
    expect_stream(33, 1, 2);
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Two lost packets due in consecutive slices, the second sent before its
  // own timeout
  // ---------------------------------------------------------------------------
  task automatic test_consecutive_holes_timeout();
    longint due;
    longint timeout_cycles;
    int     result;
    start_test("consecutive_holes_timeout", 4, 1);
    timeout_cycles = 4 * PRESCALER;
    shadow_record[34] = make_route(34, 2);
    commit_routes(32'h3100);
    auto_g = 1'b0;
    queue_commit(0, 34, 32'h3100, 0);
    wait_idle(1000);
    set_g(32'h3102);
    wait_cycles(40);
    set_g(32'h3103);
    due = cycle;
    while (cycle < due + timeout_cycles - 2) begin
      @(negedge clk);
    end
    commit_now(1, 34, 32'h3102, result);
    expect_result(result, COMMIT_HELD, "second packet just before its own timeout");
    wait_head(34, 32'h3103, 1000);
    wait_idle(1000);
    expect_stream(34, 2, 1);
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Commits without a slot
  // ---------------------------------------------------------------------------
  // A packet dropped for want of a slot is still classified by its stream. It
  // counts nowhere here, and its overrun moves F. The watch counts the cycles
  // in which such a commit of the watched stream waits beside a release of the
  // same stream, an arm pulse or a pending flush step.
  int   watch_stream = -1;
  int   seen_release_meets;
  int   seen_arm_meets;
  int   seen_flush_meets;
  int   total_arm_meets;
  int   total_flush_meets;
  logic watch_slotless[NUM_PORTS];
  logic watch_release [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_watch
    assign watch_slotless[port] = commit_bus[port].valid && commit_bus[port].no_slot
                               && (int'(commit_bus[port].stream) == watch_stream);
    assign watch_release[port]  = release_bus[port].req_valid
                               && (int'(release_bus[port].req_stream) == watch_stream);
  end

  always @(posedge clk) begin
    if (rst_n && (watch_stream >= 0)) begin
      bit slotless;
      bit releasing;
      slotless  = 1'b0;
      releasing = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        slotless  |= watch_slotless[port];
        releasing |= watch_release[port];
      end
      seen_release_meets += int'(slotless && releasing);
      seen_arm_meets     += int'(slotless && arm_pulse);
      seen_flush_meets   += int'(slotless && dut.flush_pending);
    end
  end

  task automatic expect_no_slot(commit_result_e expected, string what);
    if (model.no_slot_answers != 1) begin
      fail($sformatf("%s: %0d answers without a slot, expected 1", what, model.no_slot_answers));
    end else if (model.last_no_slot != expected) begin
      fail($sformatf("%s: answered %s, expected %s", what, model.last_no_slot.name(),
                     expected.name()));
    end
  endtask

  // Window of a stream full from base, fed by one input, its output stopped.
  // The round-robin pointer of the stream unit then follows that input.
  task automatic fill_window(int stream, int port, seq_t base, int input_port);
    shadow_record[stream] = make_route(stream, port);
    commit_routes(base);
    egress_enable[port] = 1'b0;
    for (int offset = 0; offset < WINDOW; offset++) begin
      queue_commit(input_port, stream, base + 32'(offset), 0);
    end
    wait_idle(1000);
  endtask

  // The release of the head and a commit without a slot one past the window.
  // Taken first, the commit overruns and F passes its position, so the fill
  // leaves at once. Taken second, the position is in the window and is marked
  // refused, so it too leaves at once as a fill, with no wait for a timeout
  // (it never becomes due here). The window is fed by the input before the
  // committing one, so that input wins a meeting in the same cycle except
  // for input 0.
  task automatic test_no_slot_meets_release(int port, int offset, ref int outcomes[string]);
    localparam int STREAM = 24;
    localparam int OUTPUT = 1;
    seq_t base;
    string name;
    base = 32'h4000;
    name = $sformatf("no_slot_meets_release_input%0d_%s%0d", port, (offset < 0) ? "m" : "p",
                     (offset < 0) ? -offset : offset);
    start_test(name, 2, 4);
    fill_window(STREAM, OUTPUT, base, (port + NUM_PORTS - 1) % NUM_PORTS);
    watch_stream       = STREAM;
    seen_release_meets = 0;
    fork
      begin
        wait_cycles(3 + offset);
        egress_enable[OUTPUT] = 1'b1;
      end
      begin
        wait_cycles(3);
        queue_no_slot_commit(port, STREAM, base + 32'(WINDOW), 0);
      end
    join
    wait_idle(1000);
    watch_stream = -1;
    if (model.no_slot_answers != 1) begin
      fail("commit without a slot not answered once");
    end else if (model.last_no_slot == COMMIT_OVERRUN) begin
      if (model.force_point[STREAM] != base + 32'(WINDOW + 1)) begin
        fail("model force point not moved by the overrun");
      end
      if (model.next_expected[STREAM] != base + 32'(WINDOW + 1)) begin
        fail($sformatf("head at %0h, the overrun position should have left as a fill",
                       model.next_expected[STREAM]));
      end
    end else if (model.last_no_slot == COMMIT_LATE) begin
      expect_marked(1'b1, "commit without a slot taken after the release");
      if (model.next_expected[STREAM] != base + 32'(WINDOW + 1)) begin
        fail($sformatf("head at %0h, the refused position should have left as a fill",
                       model.next_expected[STREAM]));
      end
      if (model.count_refused_fill != 1) begin
        fail("refused position not released as a fill");
      end
    end else begin
      fail($sformatf("answered %s", model.last_no_slot.name()));
    end
    if (seen_release_meets > 0) begin
      string key;
      key = model.last_no_slot.name();
      outcomes[key] = outcomes.exists(key) ? outcomes[key] + 1 : 1;
    end
    for (int index = 1; index <= 4; index++) begin
      queue_commit(index % NUM_PORTS, STREAM, base + 32'(WINDOW + index), 0);
    end
    wait_head(STREAM, base + 32'(WINDOW + 5), 2000);
    wait_idle(1000);
    $display("[%0d] %s: %s, %0d cycles waiting beside the release", cycle, test_name,
             model.last_no_slot.name(), seen_release_meets);
    expect_stream(STREAM, WINDOW + 4, 1);
    expect_counts(0, 0, 0);
    end_test();
  endtask

  task automatic test_no_slot_release_sweep();
    int outcomes[string];
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        test_no_slot_meets_release(port, offset, outcomes);
      end
    end
    start_test("no_slot_meets_release_orders", 2, 4);
    $display("[%0d] %s: commit first %0d, release first %0d", cycle, test_name,
             outcomes.exists("COMMIT_OVERRUN") ? outcomes["COMMIT_OVERRUN"] : 0,
             outcomes.exists("COMMIT_LATE") ? outcomes["COMMIT_LATE"] : 0);
    if (!outcomes.exists("COMMIT_OVERRUN") || !outcomes.exists("COMMIT_LATE")) begin
      fail("a commit and a release waiting together were not taken in both orders");
    end
    end_test();
  endtask

  // A flush step near a commit without a slot. The stream waits at a hole at
  // base with the rest of its window held, so P is base + W. The commit one
  // past the window overruns on either side of the step. The commit for the
  // hole is free before the step, where it marks the head refused and the
  // head leaves at once as a fill, and late after it, where the flush fills
  // it. It is counted either way only as no slot.
  task automatic test_no_slot_meets_flush(bit overrun, int offset);
    localparam int STREAM = 26;
    localparam int OUTPUT = 2;
    seq_t  base;
    seq_t  seq;
    bit    refused;
    string timing;
    base = 32'h5000;
    if (offset == 0) begin
      timing = "same";
    end else if (offset < 0) begin
      timing = $sformatf("commit_before%0d", -offset);
    end else begin
      timing = $sformatf("commit_after%0d", offset);
    end
    start_test({"no_slot_meets_flush_", overrun ? "overrun_" : "hole_", timing}, 1000, 4);
    shadow_record[STREAM] = make_route(STREAM, OUTPUT);
    commit_routes(base);
    for (int index = 1; index < WINDOW; index++) begin
      queue_commit(index % NUM_PORTS, STREAM, base + 32'(index), 0);
    end
    wait_idle(1000);
    seq                = overrun ? base + 32'(WINDOW) : base;
    watch_stream       = STREAM;
    seen_flush_meets   = 0;
    fork
      flush_command(STREAM, refused);
      begin
        wait_cycles(2 + offset);
        queue_no_slot_commit((offset + 4) % NUM_PORTS, STREAM, seq, 0);
      end
    join
    wait_idle(1000);
    wait_cycles(50);
    wait_idle(1000);
    watch_stream = -1;
    if (refused) begin
      fail("flush refused");
    end
    if (model.flush_running) begin
      fail("flush still running");
    end
    if (model.last_flush_point != base + 32'(WINDOW)) begin
      fail($sformatf("model flush point %0h", model.last_flush_point));
    end
    if (overrun) begin
      expect_no_slot(COMMIT_OVERRUN, "commit past the window");
      if (model.next_expected[STREAM] != base + 32'(WINDOW + 1)) begin
        fail($sformatf("head at %0h, F should have passed the overrun position",
                       model.next_expected[STREAM]));
      end
      expect_stream(STREAM, WINDOW - 1, 2);
    end else begin
      expect_no_slot(COMMIT_LATE, "commit for the hole");
      if ((offset < 0) && !model.last_no_slot_marked) begin
        fail("commit for the hole before the flush step not marked refused");
      end
      if ((offset > 0) && model.last_no_slot_marked) begin
        fail("commit for the hole after the flush step marked refused");
      end
      if (model.next_expected[STREAM] != base + 32'(WINDOW)) begin
        fail($sformatf("head at %0h, the flush should stop at P", model.next_expected[STREAM]));
      end
      expect_stream(STREAM, WINDOW - 1, 1);
    end
    $display("[%0d] %s: %0d cycles waiting beside the flush step", cycle, test_name,
             seen_flush_meets);
    total_flush_meets += seen_flush_meets;
    if (pulses_flush_done != 1) begin
      fail($sformatf("%0d flush done pulses", pulses_flush_done));
    end
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // A commit without a slot one past the window near the arm of a commit that
  // detaches the stream or moves it to another output at B = base + 20. The
  // arm leaves the context of both alone, so the overrun holds in every order.
  task automatic test_no_slot_meets_arm(bit detaching, int offset);
    localparam int STREAM = 28;
    localparam int OUTPUT = 3;
    localparam int MOVED = 0;
    seq_t  base;
    seq_t  armed_boundary;
    int    last;
    string timing;
    base = 32'h6000;
    if (offset == 0) begin
      timing = "same";
    end else if (offset < 0) begin
      timing = $sformatf("arm_before%0d", -offset);
    end else begin
      timing = $sformatf("arm_after%0d", offset);
    end
    start_test({"no_slot_meets_arm_", detaching ? "detaching_" : "moving_", timing}, 1000, 4);
    fill_window(STREAM, OUTPUT, base, 0);
    shadow_record[STREAM] = detaching ? route_t'('0) : make_route(STREAM, MOVED);
    watch_stream          = STREAM;
    seen_arm_meets        = 0;
    fork
      begin
        wait_cycles(2 + offset);
        arm_commit(base + 32'd20, armed_boundary);
      end
      begin
        wait_cycles(2);
        queue_no_slot_commit(1, STREAM, base + 32'(WINDOW), 0);
      end
    join
    wait_idle(1000);
    watch_stream = -1;
    if (armed_boundary != base + 32'd20) begin
      fail($sformatf("armed at %0h", armed_boundary));
    end
    expect_no_slot(COMMIT_OVERRUN, "commit past the window");
    if (model.force_point[STREAM] != base + 32'(WINDOW + 1)) begin
      fail("model force point not moved by the overrun");
    end
    @(negedge clk);
    egress_enable[OUTPUT] = 1'b1;
    wait_head(STREAM, base + 32'(WINDOW + 1), 1000);
    last = detaching ? 19 : 21;
    for (int index = WINDOW + 1; index <= last; index++) begin
      queue_commit(index % NUM_PORTS, STREAM, base + 32'(index), 0);
    end
    wait_head(STREAM, base + 32'(last + 1), 1000);
    retire_commit(2000);
    wait_idle(1000);
    $display("[%0d] %s: %0d cycles waiting beside the arm pulse", cycle, test_name,
             seen_arm_meets);
    total_arm_meets += seen_arm_meets;
    expect_stream(STREAM, last, 1);
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Refused positions (interface specification, section 8.4)
  // ---------------------------------------------------------------------------
  // A packet refused a slot whose row would be held marks its position
  // refused. The position leaves at once as a fill when it is the head, a
  // later packet for it is a duplicate, and the mark meets releases, the
  // force point, flush steps and arms as listed in section 8.4. The watch
  // below counts the cycles in which two requests of the watched stream wait
  // together: a commit with a slot beside one without (commit meets), and a
  // commit with a slot beside a release (duplicate meets release).
  int   seen_commit_meets;
  int   seen_duplicate_release_meets;
  logic watch_slotted[NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_watch_slotted
    assign watch_slotted[port] = commit_bus[port].valid && !commit_bus[port].no_slot
                              && (int'(commit_bus[port].stream) == watch_stream);
  end

  always @(posedge clk) begin
    if (rst_n && (watch_stream >= 0)) begin
      bit slotless;
      bit slotted;
      bit releasing;
      slotless  = 1'b0;
      slotted   = 1'b0;
      releasing = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        slotless  |= watch_slotless[port];
        slotted   |= watch_slotted[port];
        releasing |= watch_release[port];
      end
      seen_commit_meets            += int'(slotless && slotted);
      seen_duplicate_release_meets += int'(slotted && releasing);
    end
  end

  task automatic no_slot_now(int port, int stream, seq_t seq, output int result);
    longint start;
    queue_no_slot_commit(port, stream, seq, 0);
    start = cycle;
    while (((commit_queue[port].size() > 0) || commit_busy[port] || (commit_wait[port].size() > 0))
           && (cycle - start < 100)) begin
      @(negedge clk);
    end
    wait_cycles(2);
    result = last_result(port);
  endtask

  task automatic expect_marked(bit expected, string what);
    if (model.last_no_slot_marked != expected) begin
      fail($sformatf("%s: position %s refused", what, expected ? "not marked" : "marked"));
    end
  endtask

  task automatic expect_early(int stream, seq_t seq, bit late_expected, bit duplicate_expected,
                              string what);
    bit late;
    bit duplicate;
    early_probe(stream, seq, late, duplicate);
    early_idle();
    if ((late != late_expected) || (duplicate != duplicate_expected)) begin
      fail($sformatf("early check of %s: late %0d duplicate %0d, expected %0d %0d", what, late,
                     duplicate, late_expected, duplicate_expected));
    end
  endtask

  // A refused head leaves at once as a fill with T = 1,000 ticks, a refused
  // position behind a hole waits for the hole only, and a later packet for it
  // is a duplicate at the early check and at commit, and late after release.
  task automatic test_refused_head();
    localparam int STREAM = 10;
    localparam int OUTPUT = 1;
    int     result;
    longint marked;
    seq_t   base;
    base = 32'h7000;
    start_test("refused_head", 1000, 4);
    shadow_record[STREAM] = make_route(STREAM, OUTPUT);
    commit_routes(base);
    for (int offset = 1; offset <= 3; offset++) begin
      queue_commit(offset, STREAM, base + 32'(offset), 0);
    end
    wait_idle(1000);
    if (model.next_expected[STREAM] != base) begin
      fail("head did not wait at its hole");
    end
    marked = cycle;
    no_slot_now(0, STREAM, base, result);
    expect_marked(1'b1, "packet without a slot at the head");
    expect_result(result, COMMIT_LATE, "packet without a slot at the head");
    wait_head(STREAM, base + 32'd4, 400);
    $display("[%0d] %s: refused head and three held packets left %0d cycles after the mark",
             cycle, test_name, cycle - marked);
    if (cycle - marked > 200) begin
      fail("refused head waited");
    end
    // A refused position behind a hole: the head waits for the hole only
    no_slot_now(1, STREAM, base + 32'd5, result);
    expect_marked(1'b1, "packet without a slot behind a hole");
    wait_cycles(20);
    if (model.next_expected[STREAM] != base + 32'd4) begin
      fail("head passed the hole at 7004");
    end
    expect_early(STREAM, base + 32'd5, 1'b0, 1'b1, "refused 7005");
    expect_early(STREAM, base + 32'd4, 1'b0, 1'b0, "hole 7004");
    commit_now(2, STREAM, base + 32'd5, result);
    expect_result(result, COMMIT_DUPLICATE, "7005 with a slot after its mark");
    no_slot_now(3, STREAM, base + 32'd5, result);
    expect_result(result, COMMIT_DUPLICATE, "7005 without a slot after its mark");
    expect_marked(1'b0, "second packet without a slot for 7005");
    commit_now(0, STREAM, base + 32'd4, result);
    expect_result(result, COMMIT_HELD, "hole 7004 filled by its packet");
    wait_head(STREAM, base + 32'd6, 200);
    commit_now(1, STREAM, base + 32'd5, result);
    expect_result(result, COMMIT_LATE, "7005 after the release of its fill");
    wait_idle(1000);
    expect_stream(STREAM, 4, 2);
    if (model.count_refused_fill != 2) begin
      fail($sformatf("%0d refused fills, expected 2", model.count_refused_fill));
    end
    expect_counts(1, 1, 0);
    end_test();
  endtask

  // A duplicate of a refused head near the release of its fill. Taken first
  // the duplicate is counted as one, taken second it is late.
  task automatic test_duplicate_meets_refused_release(int port, int offset,
                                                       ref int outcomes[string]);
    localparam int STREAM = 12;
    localparam int OUTPUT = 2;
    int    result;
    seq_t  base;
    string name;
    base = 32'h7400;
    name = $sformatf("duplicate_meets_refused_release_input%0d_%s%0d", port,
                     (offset < 0) ? "m" : "p", (offset < 0) ? -offset : offset);
    start_test(name, 1000, 4);
    shadow_record[STREAM] = make_route(STREAM, OUTPUT);
    commit_routes(base);
    egress_enable[OUTPUT] = 1'b0;
    no_slot_now((port + 1) % NUM_PORTS, STREAM, base, result);
    expect_marked(1'b1, "packet without a slot at the head");
    wait_cycles(10);
    watch_stream                 = STREAM;
    seen_duplicate_release_meets = 0;
    fork
      begin
        wait_cycles(3 + offset);
        egress_enable[OUTPUT] = 1'b1;
      end
      begin
        wait_cycles(3);
        queue_commit(port, STREAM, base, 0);
      end
    join
    wait_idle(1000);
    watch_stream = -1;
    if (model.next_expected[STREAM] != base + 1'b1) begin
      fail("refused head did not leave");
    end
    if (seen_duplicate_release_meets > 0) begin
      string key;
      key = (model.count_duplicate == 1) ? "duplicate" : "late";
      outcomes[key] = outcomes.exists(key) ? outcomes[key] + 1 : 1;
    end
    $display("[%0d] %s: %0d duplicate, %0d late, %0d cycles waiting beside the release", cycle,
             test_name, model.count_duplicate, model.count_late, seen_duplicate_release_meets);
    if (model.count_duplicate + model.count_late != 1) begin
      fail("the second packet was not counted once");
    end
    expect_stream(STREAM, 0, 1);
    end_test();
  endtask

  task automatic test_duplicate_release_sweep();
    int outcomes[string];
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        test_duplicate_meets_refused_release(port, offset, outcomes);
      end
    end
    start_test("duplicate_meets_refused_release_orders", 2, 4);
    $display("[%0d] %s: duplicate first %0d, release first %0d", cycle, test_name,
             outcomes.exists("duplicate") ? outcomes["duplicate"] : 0,
             outcomes.exists("late") ? outcomes["late"] : 0);
    if (!outcomes.exists("duplicate") || !outcomes.exists("late")) begin
      fail("a duplicate and the release of its refused head were not taken in both orders");
    end
    end_test();
  endtask

  // A packet without a slot at base + 5 and an overrun at base + W + 2 from
  // two inputs, offset cycles apart, with the output stopped. Marked first,
  // the position is refused and below F. Taken after the overrun it is below
  // F and late, and sets no mark. Either way it leaves as a fill, and a later
  // packet for it is a duplicate after a mark and late otherwise.
  task automatic test_refused_meets_force(int offset, int slotless_port, int overrun_port,
                                         ref int outcomes[string]);
    localparam int STREAM = 14;
    localparam int OUTPUT = 3;
    int    result;
    seq_t  base;
    string timing;
    base = 32'h7800;
    if (offset == 0) begin
      timing = "same";
    end else if (offset < 0) begin
      timing = $sformatf("overrun_before%0d", -offset);
    end else begin
      timing = $sformatf("overrun_after%0d", offset);
    end
    start_test($sformatf("refused_meets_force_%s_inputs%0d%0d", timing, slotless_port,
                         overrun_port), 1000, 4);
    shadow_record[STREAM] = make_route(STREAM, OUTPUT);
    commit_routes(base);
    egress_enable[OUTPUT] = 1'b0;
    for (int index = 1; index <= 3; index++) begin
      queue_commit(index % NUM_PORTS, STREAM, base + 32'(index), 0);
    end
    wait_idle(1000);
    watch_stream      = STREAM;
    seen_commit_meets = 0;
    fork
      begin
        wait_cycles(3 + offset);
        queue_commit(overrun_port, STREAM, base + 32'(WINDOW + 2), 0);
      end
      begin
        wait_cycles(3);
        queue_no_slot_commit(slotless_port, STREAM, base + 32'd5, 0);
      end
    join
    wait_idle(1000);
    watch_stream = -1;
    if (model.count_overrun != 1) begin
      fail("overrun not counted");
    end
    if (model.force_point[STREAM] != base + 32'(WINDOW + 3)) begin
      fail("force point not moved by the overrun");
    end
    if (seen_commit_meets > 0) begin
      string key;
      key = model.last_no_slot_marked ? "marked" : "late";
      outcomes[key] = outcomes.exists(key) ? outcomes[key] + 1 : 1;
    end
    $display("[%0d] %s: %s, %0d cycles waiting together", cycle, test_name,
             model.last_no_slot_marked ? "marked" : "late", seen_commit_meets);
    if (offset <= -1 && model.last_no_slot_marked) begin
      fail("packet without a slot marked after the overrun moved F past it");
    end
    if (offset >= 1 && !model.last_no_slot_marked) begin
      fail("packet without a slot not marked before the overrun");
    end
    // A later packet: duplicate after the mark, late below F otherwise
    commit_now((overrun_port + 1) % NUM_PORTS, STREAM, base + 32'd5, result);
    expect_result(result, model.last_no_slot_marked ? COMMIT_DUPLICATE : COMMIT_LATE,
                  "later packet for base + 5");
    @(negedge clk);
    egress_enable[OUTPUT] = 1'b1;
    wait_head(STREAM, base + 32'(WINDOW + 3), 1000);
    wait_idle(1000);
    expect_stream(STREAM, 3, WINDOW);
    expect_counts(model.last_no_slot_marked ? 0 : 1, model.last_no_slot_marked ? 1 : 0, 1);
    end_test();
  endtask

  task automatic test_refused_force_sweep();
    int outcomes[string];
    for (int offset = -2; offset <= 2; offset++) begin
      test_refused_meets_force(offset, 1, 2, outcomes);
    end
    // The same cycle from every pair of inputs, so that the round-robin
    // order takes each commit first
    for (int slotless_port = 0; slotless_port < NUM_PORTS; slotless_port++) begin
      for (int overrun_port = 0; overrun_port < NUM_PORTS; overrun_port++) begin
        if (overrun_port != slotless_port) begin
          test_refused_meets_force(0, slotless_port, overrun_port, outcomes);
        end
      end
    end
    start_test("refused_meets_force_orders", 2, 4);
    $display("[%0d] %s: marked first %0d, overrun first %0d", cycle, test_name,
             outcomes.exists("marked") ? outcomes["marked"] : 0,
             outcomes.exists("late") ? outcomes["late"] : 0);
    if (!outcomes.exists("marked") || !outcomes.exists("late")) begin
      fail("a commit without a slot and an overrun were not taken in both orders");
    end
    end_test();
  endtask

  // A mark above every held position near a flush step. The stream waits at
  // a hole at base with base + 1 to base + 3 held. Marked before the step,
  // base + 5 counts towards P = base + 6. Taken after the step with P =
  // base + 4, it is above P, so it is still marked and leaves as a fill. The
  // hole at base + 4 is below P only in the first order, so the flush ends at
  // base + 6 or base + 4 and the head then waits at base + 4 for its packet.
  task automatic test_refused_meets_flush(int offset);
    localparam int STREAM = 16;
    localparam int OUTPUT = 0;
    int    result;
    bit    refused;
    seq_t  base;
    seq_t  point;
    string timing;
    base = 32'h7C00;
    if (offset == 0) begin
      timing = "same";
    end else if (offset < 0) begin
      timing = $sformatf("commit_before%0d", -offset);
    end else begin
      timing = $sformatf("commit_after%0d", offset);
    end
    start_test({"refused_meets_flush_", timing}, 1000, 4);
    shadow_record[STREAM] = make_route(STREAM, OUTPUT);
    commit_routes(base);
    for (int index = 1; index <= 3; index++) begin
      queue_commit(index % NUM_PORTS, STREAM, base + 32'(index), 0);
    end
    wait_idle(1000);
    watch_stream     = STREAM;
    seen_flush_meets = 0;
    fork
      flush_command(STREAM, refused);
      begin
        wait_cycles(2 + offset);
        queue_no_slot_commit((offset + 4) % NUM_PORTS, STREAM, base + 32'd5, 0);
      end
    join
    wait_idle(1000);
    wait_cycles(50);
    wait_idle(1000);
    watch_stream = -1;
    if (refused) begin
      fail("flush refused");
    end
    if (model.flush_running) begin
      fail("flush still running");
    end
    point = model.last_flush_point;
    $display("[%0d] %s: flush point %0h, %0d cycles waiting beside the flush step", cycle,
             test_name, point, seen_flush_meets);
    total_flush_meets += seen_flush_meets;
    expect_marked(1'b1, "packet without a slot above the held positions");
    if ((point != base + 32'd6) && (point != base + 32'd4)) begin
      fail($sformatf("flush point %0h", point));
    end
    if ((offset < 0) && (point != base + 32'd6)) begin
      fail("mark set before the flush step not counted towards P");
    end
    if ((offset > 0) && (point != base + 32'd4)) begin
      fail("mark set after the flush step counted towards P");
    end
    if (point == base + 32'd6) begin
      if (model.next_expected[STREAM] != base + 32'd6) begin
        fail($sformatf("head at %0h, expected the flush point", model.next_expected[STREAM]));
      end
      expect_stream(STREAM, 3, 3);
    end else begin
      if (model.next_expected[STREAM] != base + 32'd4) begin
        fail($sformatf("head at %0h, expected the hole at base + 4",
                       model.next_expected[STREAM]));
      end
      commit_now(1, STREAM, base + 32'd4, result);
      expect_result(result, COMMIT_HELD, "base + 4 above the flush point");
      wait_head(STREAM, base + 32'd6, 200);
      wait_idle(1000);
      expect_stream(STREAM, 4, 2);
    end
    if (pulses_flush_done != 1) begin
      fail($sformatf("%0d flush done pulses", pulses_flush_done));
    end
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // A stream moving from output 1 to output 2 at B = base + 4. A packet
  // without a slot at base + 2, below B, is marked near the arm, and one at
  // base + 6, at or past B, after it. Each fill leaves by the route and epoch
  // of its own sequence, which the model checks at every release.
  task automatic test_refused_meets_move(int offset);
    localparam int STREAM = 18;
    int    result;
    seq_t  base;
    seq_t  armed_boundary;
    string timing;
    base = 32'h8000;
    if (offset == 0) begin
      timing = "same";
    end else if (offset < 0) begin
      timing = $sformatf("arm_before%0d", -offset);
    end else begin
      timing = $sformatf("arm_after%0d", offset);
    end
    start_test({"refused_meets_move_", timing}, 1000, 4);
    shadow_record[STREAM] = make_route(STREAM, 1);
    commit_routes(base - 32'd16);
    for (int index = -16; index < 0; index++) begin
      queue_commit((index + 16) % NUM_PORTS, STREAM, base + 32'(index), 0);
    end
    wait_head(STREAM, base, 1000);
    wait_idle(1000);
    egress_enable[1]      = 1'b0;
    egress_enable[2]      = 1'b0;
    shadow_record[STREAM] = make_route(STREAM, 2);
    watch_stream          = STREAM;
    seen_arm_meets        = 0;
    fork
      begin
        wait_cycles(2 + offset);
        arm_commit(base + 32'd4, armed_boundary);
      end
      begin
        wait_cycles(2);
        queue_no_slot_commit(1, STREAM, base + 32'd2, 0);
      end
    join
    wait_idle(1000);
    watch_stream = -1;
    total_arm_meets += seen_arm_meets;
    if (armed_boundary != base + 32'd4) begin
      fail($sformatf("armed at %0h", armed_boundary));
    end
    expect_marked(1'b1, "packet without a slot below B");
    no_slot_now(2, STREAM, base + 32'd6, result);
    expect_marked(1'b1, "packet without a slot past B");
    for (int index = 0; index <= 7; index++) begin
      if ((index != 2) && (index != 6)) begin
        queue_commit(index % NUM_PORTS, STREAM, base + 32'(index), 0);
      end
    end
    wait_idle(1000);
    @(negedge clk);
    egress_enable[1] = 1'b1;
    wait_head(STREAM, base + 32'd4, 1000);
    egress_enable[2] = 1'b1;
    wait_head(STREAM, base + 32'd8, 1000);
    retire_commit(2000);
    wait_idle(1000);
    $display("[%0d] %s: %0d cycles waiting beside the arm pulse", cycle, test_name,
             seen_arm_meets);
    expect_stream(STREAM, 16 + 6, 2);
    if (model.count_refused_fill != 2) begin
      fail($sformatf("%0d refused fills, expected 2", model.count_refused_fill));
    end
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // A stream detaching at B = base + 4 with a mark below B near the arm. The
  // mark leaves as a fill before the commit retires. A packet without a slot
  // at or past B cannot reach the stream, because its lookup reads the shadow
  // copy; committed anyway with the old epoch it is late and sets no mark.
  // The stream is then attached again at a later boundary and starts with no
  // mark, which the model and the checker assert at the arm.
  task automatic test_refused_detach(int offset);
    localparam int STREAM = 20;
    localparam int OUTPUT = 1;
    int    result;
    seq_t  base;
    seq_t  armed_boundary;
    string timing;
    base = 32'h8400;
    if (offset == 0) begin
      timing = "same";
    end else if (offset < 0) begin
      timing = $sformatf("arm_before%0d", -offset);
    end else begin
      timing = $sformatf("arm_after%0d", offset);
    end
    start_test({"refused_detach_", timing}, 1000, 4);
    shadow_record[STREAM] = make_route(STREAM, OUTPUT);
    commit_routes(base);
    egress_enable[OUTPUT] = 1'b0;
    queue_commit(0, STREAM, base, 0);
    queue_commit(1, STREAM, base + 32'd1, 0);
    wait_idle(1000);
    shadow_record[STREAM] = '0;
    watch_stream          = STREAM;
    seen_arm_meets        = 0;
    fork
      begin
        wait_cycles(2 + offset);
        arm_commit(base + 32'd4, armed_boundary);
      end
      begin
        wait_cycles(2);
        queue_no_slot_commit(2, STREAM, base + 32'd3, 0);
      end
    join
    wait_idle(1000);
    watch_stream = -1;
    total_arm_meets += seen_arm_meets;
    expect_marked(1'b1, "packet without a slot below B");
    begin
      commit_item_t item;
      item.stream     = STREAM;
      item.seq        = base + 32'd5;
      item.not_before = 0;
      item.stale      = 1'b1;
      item.no_slot    = 1'b1;
      commit_queue[3].push_back(item);
    end
    wait_idle(1000);
    expect_result(last_result(3), COMMIT_LATE, "commit without a slot past B, another epoch");
    expect_marked(1'b0, "commit without a slot past B, another epoch");
    @(negedge clk);
    egress_enable[OUTPUT] = 1'b1;
    wait_cycles(50);
    if (model.next_expected[STREAM] != base + 32'd2) begin
      fail("detaching head passed its hole at base + 2");
    end
    commit_now(0, STREAM, base + 32'd2, result);
    expect_result(result, COMMIT_HELD, "base + 2");
    wait_head(STREAM, base + 32'd4, 1000);
    retire_commit(2000);
    wait_idle(1000);
    expect_stream(STREAM, 3, 1);
    // Attached again: the arm clears the context, marks included
    shadow_record[STREAM] = make_route(STREAM, OUTPUT);
    commit_routes(base + 32'd40);
    if (dut.refused[STREAM] != '0) begin
      fail("refused marks left after the stream was attached again");
    end
    no_slot_now(1, STREAM, base + 32'd41, result);
    expect_marked(1'b1, "packet without a slot after the new attach");
    commit_now(2, STREAM, base + 32'd40, result);
    expect_result(result, COMMIT_HELD, "first position after the new attach");
    wait_head(STREAM, base + 32'd42, 1000);
    wait_idle(1000);
    expect_stream(STREAM, 4, 2);
    expect_counts(0, 0, 0);
    end_test();
  endtask

  // Marks on both sides of the 2^32 wrap, at the head and behind a hole,
  // then a flush across the wrap
  task automatic test_refused_wrap();
    localparam int STREAM = 22;
    localparam int OUTPUT = 3;
    int   result;
    bit   refused;
    seq_t base;
    base = 32'hFFFF_FFFC;
    start_test("refused_wrap", 1000, 4);
    shadow_record[STREAM] = make_route(STREAM, OUTPUT);
    commit_routes(base);
    queue_commit(0, STREAM, base, 0);
    queue_commit(1, STREAM, base + 32'd1, 0);
    wait_idle(1000);
    no_slot_now(2, STREAM, 32'hFFFF_FFFE, result);
    expect_marked(1'b1, "FFFFFFFE");
    no_slot_now(3, STREAM, 32'hFFFF_FFFF, result);
    expect_marked(1'b1, "FFFFFFFF");
    no_slot_now(0, STREAM, 32'h0000_0001, result);
    expect_marked(1'b1, "00000001");
    wait_head(STREAM, 32'h0000_0000, 1000);
    wait_cycles(20);
    if (model.next_expected[STREAM] != 32'h0000_0000) begin
      fail("head passed the hole at 0");
    end
    expect_early(STREAM, 32'hFFFF_FFFF, 1'b1, 1'b0, "FFFFFFFF after its fill");
    expect_early(STREAM, 32'h0000_0001, 1'b0, 1'b1, "refused 00000001");
    commit_now(1, STREAM, 32'h0000_0001, result);
    expect_result(result, COMMIT_DUPLICATE, "00000001 after its mark");
    no_slot_now(2, STREAM, 32'h0000_0005, result);
    expect_marked(1'b1, "00000005");
    commit_now(3, STREAM, 32'h0000_0003, result);
    expect_result(result, COMMIT_HELD, "00000003");
    flush_command(STREAM, refused);
    if (refused) begin
      fail("flush refused");
    end
    wait_head(STREAM, 32'h0000_0006, 1000);
    wait_idle(1000);
    if (model.last_flush_point != 32'h0000_0006) begin
      fail($sformatf("flush point %0h, expected 6", model.last_flush_point));
    end
    commit_now(0, STREAM, 32'h0000_0005, result);
    expect_result(result, COMMIT_LATE, "00000005 after its fill");
    wait_idle(1000);
    expect_stream(STREAM, 3, 7);
    if (model.count_refused_fill != 4) begin
      fail($sformatf("%0d refused fills, expected 4", model.count_refused_fill));
    end
    expect_counts(1, 1, 0);
    end_test();
  endtask

  task automatic run_tests();
    test_in_order();
    test_displaced();
    test_release_latency();
    test_fill_at_expiry();
    test_duplicate_late();
    test_stale_epoch();
    test_overrun();
    test_wrap();
    test_fill_race();
    test_expiry_timing(1, 8, "expiry_t1_fast");
    test_expiry_timing(1, 864, "expiry_t1_slow");
    test_expiry_timing(1000, 8, "expiry_t1000_fast");
    test_expiry_timing(1000, 864, "expiry_t1000_slow");
    test_four_holes();
    test_consecutive_holes();
    test_stall_recovery();
    test_lost_packet();
    test_flush_traffic();
    test_flush_detached();
    for (int offset = -2; offset <= 2; offset++) begin
      test_flush_meets_arm(1'b0, offset);
      test_flush_meets_arm(1'b1, offset);
    end
    test_boundary_switch();
    test_back_to_back();
    test_event_rate();
    test_rebase_lower();
    test_timeout_change();
    test_reset_traffic();
    test_random();
    test_release_mask(1'b1, "release_mask_stale_expiry");
    test_release_mask(1'b0, "release_mask_same_output");
    test_consecutive_holes_timeout();
    test_no_slot_release_sweep();
    total_arm_meets   = 0;
    total_flush_meets = 0;
    for (int offset = -2; offset <= 2; offset++) begin
      test_no_slot_meets_flush(1'b1, offset);
      test_no_slot_meets_flush(1'b0, offset);
      test_no_slot_meets_arm(1'b1, offset);
      test_no_slot_meets_arm(1'b0, offset);
    end
    start_test("no_slot_meetings", 2, 4);
    if (total_flush_meets == 0) begin
      fail("no commit without a slot waited beside a flush step");
    end
    if (total_arm_meets == 0) begin
      fail("no commit without a slot waited beside an arm pulse");
    end
    end_test();
    test_refused_head();
    test_duplicate_release_sweep();
    test_refused_force_sweep();
    total_arm_meets   = 0;
    total_flush_meets = 0;
    for (int offset = -2; offset <= 2; offset++) begin
      test_refused_meets_flush(offset);
      test_refused_meets_move(offset);
      test_refused_detach(offset);
    end
    start_test("refused_meetings", 2, 4);
    if (total_flush_meets == 0) begin
      fail("no mark waited beside a flush step");
    end
    if (total_arm_meets == 0) begin
      fail("no mark waited beside an arm pulse");
    end
    end_test();
    test_refused_wrap();
  endtask
