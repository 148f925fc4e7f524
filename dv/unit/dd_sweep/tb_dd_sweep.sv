// =============================================================================
// tb_dd_sweep.sv : unit testbench of the sweep with the store
// =============================================================================

module tb_dd_sweep;
  import cpr_dd_pkg::*;
  import tb_dd_sweep_model_pkg::*;

  localparam int BANKS = BANKS_FULL;
  localparam int RING_BINS = RING_BINS_FULL;
  localparam int GROUPS = CHANNELS / BANKS;
  localparam int GROUP_INDEX_BITS = $clog2(GROUPS);
  localparam int ADDRESS_BITS = $clog2(RING_BINS * GROUPS);
  localparam int TRIAL_BITS = $clog2(TRIALS);
  localparam int SUM_BITS = VALUE_BITS + $clog2(CHANNELS);
  // Channels of one packet write in this testbench
  localparam int PACKET_BANKS = PACKET_CHANNELS;
  localparam int RESET_CYCLES = 4;
  localparam longint RUN_WATCHDOG = 3_000_000;
  localparam int RANDOM_RUNS = 6;
  localparam int WAIT_WATCHDOG = 40_000;
  localparam int REPORT_LIMIT = 30;

  typedef logic [BANKS-1:0] mask_t;

  // ---------------------------------------------------------------------------
  // Clock, reset, results
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     passed;
  int     failed;
  string  test_name;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // The cycle watchdog ends a run that stops making progress
  always @(posedge clk) begin
    if (cycle == RUN_WATCHDOG) begin
      check(0, $sformatf("watchdog: run not finished after %0d cycles", RUN_WATCHDOG));
      $display("dd_sweep: %0d passed, %0d failed", passed, failed);
      $error("sweep unit test failed");
      $finish;
    end
  end

  function automatic void check(bit condition, string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) $display("FAIL cycle %0d %s: %s", cycle, test_name, text);
    end
  endfunction

  // Fixed-seed generators, one for each process that draws. Processes woken
  // by the same clock edge run in an order that differs between simulators,
  // so a shared generator would give each simulator its own stimulus.
  typedef enum int {
    STREAM_MAIN,
    STREAM_SEARCH,
    STREAM_SLOPES,
    STREAMS
  } stream_e;

  localparam logic [63:0] RANDOM_START = 64'h2545_F491_4F6C_DD1D;
  localparam logic [63:0] STREAM_STEP = 64'h9E37_79B9_7F4A_7C15;

  logic [63:0] random_state[STREAMS];

  function automatic int unsigned draw(stream_e stream = STREAM_MAIN);
    logic [63:0] state;
    state = random_state[stream];
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    random_state[stream] = state;
    return state[31:0];
  endfunction

  function automatic int below(int limit, stream_e stream = STREAM_MAIN);
    return (limit <= 1) ? 0 : int'(draw(stream) % limit);
  endfunction

  function automatic int between(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function automatic bit chance(int percent, stream_e stream = STREAM_MAIN);
    return below(100, stream) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  config_t cfg;
  logic    restart;
  events_t events;

  cpr_dd_window_if window_bus ();
  cpr_dd_commit_if commit_bus ();
  cpr_dd_slope_if #(
      .BANKS     (BANKS),
      .GROUP_BITS(GROUP_INDEX_BITS)
  ) slope_bus ();
  cpr_dd_store_if #(
      .BANKS       (BANKS),
      .ADDRESS_BITS(ADDRESS_BITS)
  ) store_bus ();
  cpr_dd_result_if #(
      .TRIALS    (TRIALS),
      .TRIAL_BITS(TRIAL_BITS),
      .SUM_BITS  (SUM_BITS)
  ) result_bus ();

  cpr_dd_store #(
      .CHANNELS (CHANNELS),
      .BANKS    (BANKS),
      .RING_BINS(RING_BINS)
  ) u_store (
      .clk  (clk),
      .store(store_bus)
  );

  cpr_dd_sweep #(
      .CHANNELS (CHANNELS),
      .BANKS    (BANKS),
      .TRIALS   (TRIALS),
      .RING_BINS(RING_BINS)
  ) u_sweep (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .restart(restart),
      .window (window_bus),
      .commit (commit_bus),
      .slopes (slope_bus),
      .store  (store_bus),
      .results(result_bus),
      .events (events)
  );

  sweep_model model;

  // ---------------------------------------------------------------------------
  // Runs
  // ---------------------------------------------------------------------------
  typedef struct {
    seq_t   origin;
    int     d0;
    int     klim;
    epoch_t base_epoch;
    seq_t   boundaries[$];
    epoch_t epochs[$];
    seq_t   newest_at_restart;
  } run_t;

  run_t   runs                 [$];
  int     producer_run;
  int     consumer_run;
  bit     consumer_started;
  seq_t   expected_next;

  // Totals compared at the end of the test
  longint clamped_expected;
  longint clamped_seen;
  longint skipped_expected;
  longint skipped_seen;
  longint discarded_expected;
  longint discarded_seen;
  int     passes_checked;
  int     skips_seen;
  int     restarts_seen;
  int     passes_clamped;
  int     passes_incomplete;
  int     aborts_in_last_group;
  longint stolen_cycles;
  longint buffer_wait_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      clamped_seen   <= clamped_seen + longint'(events.clamped);
      skipped_seen   <= skipped_seen + longint'(events.skipped);
      discarded_seen <= discarded_seen + longint'(events.discarded_outputs);
      if (store_bus.write && store_bus.read) stolen_cycles <= stolen_cycles + 1;
      if (u_sweep.due_q && !u_sweep.fill_free && u_sweep.state_q == u_sweep.PASS_IDLE) begin
        buffer_wait_cycles <= buffer_wait_cycles + 1;
      end
    end
  end

  function automatic epoch_t expected_epoch(run_t run, seq_t output_time);
    epoch_t epoch;
    epoch = run.base_epoch;
    foreach (run.boundaries[index]) begin
      if (seq_diff(output_time, run.boundaries[index]) >= 0) epoch = run.epochs[index];
    end
    return epoch;
  endfunction

  // ---------------------------------------------------------------------------
  // Slope tables and commits, as the tables unit would serve them
  // ---------------------------------------------------------------------------
  int     slope_copies      [    2] [CHANNELS];
  bit     active_copy;
  epoch_t epoch;
  bit     arm_request;
  seq_t   arm_boundary;
  slope_t slope_stage       [BANKS];
  bit     slope_stage_valid;
  int     swap_wait;
  int     swap_delay;

  always @(posedge clk) begin
    bit copy;
    bit boundary_reached;
    for (int bank = 0; bank < BANKS; bank++) begin
      slope_bus.slopes[bank] <= slope_stage_valid ? slope_stage[bank] :
          slope_t'(draw(STREAM_SLOPES));
    end
    slope_stage_valid = slope_bus.read;
    if (slope_bus.read) begin
      copy = slope_bus.shadow ? !active_copy : active_copy;
      for (int bank = 0; bank < BANKS; bank++) begin
        slope_stage[bank] = slope_t'(slope_copies[copy][BANKS*slope_bus.group+bank]);
      end
      check(!slope_bus.shadow || commit_bus.slope_pending, "shadow slopes read with no commit");
    end

    // The swap, some cycles late at random so that passes past the boundary
    // also read the shadow copy, and the early completion at a restart
    boundary_reached = seq_diff(commit_bus.next_output, commit_bus.boundary) >= 0;
    if (commit_bus.slope_pending && window_bus.running && boundary_reached) swap_wait++;
    if (commit_bus.slope_pending && (swap_wait > swap_delay || restart)) begin
      swap_wait = 0;
      active_copy = !active_copy;
      epoch = epoch + 1'b1;
      commit_bus.epoch <= epoch;
      commit_bus.slope_pending <= 1'b0;
    end else if (arm_request) begin
      commit_bus.slope_pending <= 1'b1;
      commit_bus.boundary <= arm_boundary;
    end
    arm_request = 0;
  end

  // Some tables hold a few channels of the largest slope, which clamp early
  function automatic void new_slopes(int copy, int limit);
    bit extreme;
    extreme = chance(25);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (chance(10)) begin
        slope_copies[copy][channel] = 0;
      end else if (extreme && chance(2)) begin
        slope_copies[copy][channel] = 65535;
      end else begin
        slope_copies[copy][channel] = below(limit + 1);
      end
    end
  endfunction

  function automatic slopes_t copy_values(int copy);
    slopes_t values;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      values[channel] = slope_copies[copy][channel];
    end
    return values;
  endfunction

  // Arms a commit of new slopes with boundary B, swapped by the always block
  task automatic commit_slopes(seq_t boundary, int limit);
    new_slopes(!active_copy, limit);
    model.epochs[epoch+1'b1] = copy_values(!active_copy);
    runs[producer_run].boundaries.push_back(boundary);
    runs[producer_run].epochs.push_back(epoch + 1'b1);
    // Armed between edges, so that the always block takes it at the next one
    @(negedge clk);
    arm_boundary = boundary;
    arm_request  = 1;
    swap_delay   = chance(50) ? 0 : between(1, 600);
    @(posedge clk);
  endtask

  // While nothing runs, a commit swaps at once
  task automatic swap_now(int limit);
    new_slopes(!active_copy, limit);
    active_copy = !active_copy;
    epoch = epoch + 1'b1;
    model.epochs[epoch] = copy_values(active_copy);
    commit_bus.epoch <= epoch;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Search side: takes events, reads the buffers and checks every sum
  // ---------------------------------------------------------------------------
  int ready_percent;
  int read_gap_max;
  bit search_busy;

  task automatic take_pass(result_kind_e kind, logic buffer, seq_t output_time, epoch_t pass_epoch,
                           logic incomplete, logic [TRIALS-1:0] clamped);
    run_t  run;
    pass_t expected;
    int    clamp_count;
    bit    known;

    run = runs[consumer_run];
    check(output_time == expected_next, $sformatf(
          "pass of output %0d while output %0d is next", output_time, expected_next));
    expected_next = output_time + 1'b1;
    check(pass_epoch == expected_epoch(run, output_time), $sformatf(
          "output %0d swept with epoch %0d, expected %0d",
          output_time,
          pass_epoch,
          expected_epoch(
              run, output_time
          )
          ));
    known = model.knows(output_time, run.klim) && model.epochs.exists(pass_epoch);
    check(known, $sformatf("output %0d swept before its bins were written", output_time));
    if (known) begin
      expected = model.sweep(output_time, pass_epoch, run.d0, run.klim);
      check(incomplete == model.output_incomplete(output_time, run.klim), $sformatf(
            "output %0d incomplete flag %0b", output_time, incomplete));
      clamp_count = 0;
      for (int trial = 0; trial < TRIALS; trial++) begin
        check(clamped[trial] == expected.clamped[trial], $sformatf(
              "output %0d trial %0d clamped %0b", output_time, trial, clamped[trial]));
        clamp_count += int'(expected.clamped[trial]);
      end
      clamped_expected += clamp_count;
      if (clamp_count != 0) passes_clamped++;
      if (incomplete) passes_incomplete++;
    end

    for (int trial = 0; trial < TRIALS; trial++) begin
      repeat (below(read_gap_max + 1, STREAM_SEARCH)) @(posedge clk);
      result_bus.read        <= 1'b1;
      result_bus.read_buffer <= buffer;
      result_bus.read_trial  <= TRIAL_BITS'(trial);
      @(posedge clk);
      result_bus.read <= 1'b0;
      @(posedge clk);
      if (known) begin
        check(int'(result_bus.read_sum) == expected.sums[trial], $sformatf(
              "output %0d trial %0d sum %0d, expected %0d",
              output_time,
              trial,
              result_bus.read_sum,
              expected.sums[trial]
              ));
      end
    end
    result_bus.done        <= 1'b1;
    result_bus.done_buffer <= buffer;
    @(posedge clk);
    result_bus.done <= 1'b0;
    passes_checked++;
    model.forget_before(output_time - 1'b1);
  endtask

  task automatic search_loop();
    result_kind_e              kind;
    logic                      buffer;
    seq_t                      output_time;
    seq_t                      skip_count;
    epoch_t                    pass_epoch;
    logic                      incomplete;
    logic         [TRIALS-1:0] clamped;
    run_t                      run;
    longint                    due;

    forever begin
      result_bus.ready <= chance(ready_percent, STREAM_SEARCH);
      @(posedge clk);
      search_busy = 0;
      if (result_bus.valid && result_bus.ready) begin
        search_busy = 1;
        kind        = result_bus.kind;
        buffer      = result_bus.buffer;
        output_time = result_bus.output_time;
        skip_count  = result_bus.skip_count;
        pass_epoch  = result_bus.epoch;
        incomplete  = result_bus.incomplete;
        clamped     = result_bus.clamped;
        if (!consumer_started && (kind != RESULT_RESTART)) begin
          consumer_started = 1;
          expected_next    = runs[consumer_run].origin;
        end
        case (kind)
          RESULT_PASS: begin
            result_bus.ready <= 1'b0;
            take_pass(kind, buffer, output_time, pass_epoch, incomplete, clamped);
          end
          RESULT_SKIP: begin
            skips_seen++;
            check(output_time == expected_next, $sformatf(
                  "skip from output %0d while output %0d is next", output_time, expected_next));
            check(skip_count != 0, "skip of no output");
            expected_next = output_time + skip_count;
            skipped_expected += longint'(skip_count);
          end
          default: begin
            restarts_seen++;
            check(consumer_run < runs.size(), "restart of no run");
            run = runs[consumer_run];
            if (consumer_started) begin
              due = longint'(seq_diff(run.newest_at_restart, expected_next)) - run.klim + 1;
              if (due > 0) discarded_expected += due;
            end
            consumer_run++;
            consumer_started = 0;
          end
        endcase
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Bins side: store writes, window and skips
  // ---------------------------------------------------------------------------
  typedef enum int {
    PACE_STEADY,
    PACE_BURST,
    PACE_PRESSURE
  } pace_e;

  seq_t newest;
  seq_t next_bin;
  int   write_gap_max;
  int   packet_percent;
  int   value_range;
  int   mark_rate;

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // The strobe stays high into a write that follows at once, and the caller
  // drops it after the last one. Verilator does not keep the order of two
  // nonblocking assignments to one signal in a time step, so a drop and a new
  // write at the same edge would lose the write.
  task automatic store_write(int row, mask_t mask, int values[BANKS]);
    int gap;
    store_bus.write         <= 1'b1;
    store_bus.write_address <= ADDRESS_BITS'(row);
    store_bus.write_mask    <= mask;
    for (int bank = 0; bank < BANKS; bank++) store_bus.write_data[bank] <= value_t'(values[bank]);
    @(posedge clk);
    gap = below(write_gap_max + 1);
    if (gap != 0) begin
      store_bus.write <= 1'b0;
      wait_cycles(gap);
    end
  endtask

  function automatic int random_value();
    case (below(
        16
    ))
      0: return 32767;
      1: return -32768;
      default: return between(-value_range, value_range - 1);
    endcase
  endfunction

  // Writes bin n into its slot once no output older than n - W + 1 is left
  task automatic produce_bin(pace_e pace);
    seq_t    bin;
    int      slot;
    int      row_values[BANKS];
    values_t values;
    mask_t   mask;
    int      waited;
    bit      mark;

    bin    = next_bin;
    slot   = int'(bin % RING_BINS);
    waited = 0;
    while (seq_diff(
        window_bus.reader, bin - RING_BINS
    ) <= 0 || (pace == PACE_STEADY && seq_diff(
        bin, window_bus.reader
    ) > runs[producer_run].klim + 2)) begin
      if (pace == PACE_PRESSURE && seq_diff(window_bus.reader, bin - RING_BINS) <= 0) begin
        window_bus.skip_request <= 1'b1;
        window_bus.skip_floor   <= bin - RING_BINS + 1;
      end
      @(posedge clk);
      waited++;
      if (waited == WAIT_WATCHDOG) begin
        check(0, $sformatf("bin %0d waited %0d cycles for its slot", bin, waited));
        break;
      end
    end
    window_bus.skip_request <= 1'b0;

    // The first write clears the slot, then packets of eight channels
    foreach (values[channel]) values[channel] = 0;
    foreach (row_values[bank]) row_values[bank] = 0;
    for (int group = 0; group < GROUPS; group++) begin
      store_write(slot * GROUPS + group, '1, row_values);
    end
    for (int group = 0; group < GROUPS; group++) begin
      for (int packet = 0; packet < BANKS / PACKET_BANKS; packet++) begin
        if (chance(packet_percent)) begin
          mask = '0;
          foreach (row_values[bank]) row_values[bank] = random_value();
          for (int lane = 0; lane < PACKET_BANKS; lane++) begin
            mask[packet*PACKET_BANKS+lane] = 1'b1;
            values[BANKS*group+packet*PACKET_BANKS+lane] = row_values[packet*PACKET_BANKS+lane];
          end
          store_write(slot * GROUPS + group, mask, row_values);
        end
      end
    end
    store_bus.write <= 1'b0;

    // Close and report clean
    mark = below(1000) < mark_rate;
    model.add_bin(bin, values, mark);
    newest = bin;
    window_bus.newest          <= bin;
    window_bus.cleared         <= bin + 1'b1;
    window_bus.walk_valid      <= 1'b1;
    window_bus.walk_bin        <= bin;
    window_bus.walk_incomplete <= mark;
    @(posedge clk);
    window_bus.walk_valid <= 1'b0;
    next_bin = bin + 1'b1;
  endtask

  task automatic produce(int count, pace_e pace);
    repeat (count) produce_bin(pace);
  endtask

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  task automatic start_run(seq_t origin, int klim, int d0, int slope_limit);
    run_t run;
    cfg.klim <= klim_t'(klim);
    cfg.d0   <= d0_t'(d0);
    swap_now(slope_limit);
    run.origin            = origin;
    run.d0                = d0;
    run.klim              = klim;
    run.base_epoch        = epoch;
    run.newest_at_restart = '0;
    runs.push_back(run);
    producer_run = runs.size() - 1;
    model.bin_values.delete();
    model.incomplete.delete();
    next_bin = origin;
    newest   = origin - 1'b1;
    window_bus.running <= 1'b1;
    window_bus.origin  <= origin;
    window_bus.newest  <= origin - 1'b1;
    window_bus.cleared <= origin;
    commit_bus.running <= 1'b1;
    @(posedge clk);
  endtask

  task automatic restart_run();
    runs[producer_run].newest_at_restart = newest;
    restart                 <= 1'b1;
    window_bus.skip_request <= 1'b0;
    @(posedge clk);
    // The bins take the restart at the same edge
    restart            <= 1'b0;
    window_bus.running <= 1'b0;
    commit_bus.running <= 1'b0;
    @(posedge clk);
    check(commit_bus.next_output == '0, "next output not 0 after a restart");
  endtask

  // Every output whose bins are written is finished or skipped
  task automatic wait_swept();
    int   waited;
    seq_t reader;
    waited = 0;
    reader = window_bus.reader;
    while (seq_diff(
        window_bus.reader, newest - runs[producer_run].klim
    ) <= 0) begin
      @(posedge clk);
      waited++;
      if (window_bus.reader != reader) waited = 0;
      reader = window_bus.reader;
      if (waited == WAIT_WATCHDOG) begin
        check(0, $sformatf(
              "reader %0d stuck before output %0d",
              window_bus.reader,
              newest - runs[producer_run].klim
              ));
        break;
      end
    end
  endtask

  // Every event taken by the search
  task automatic wait_events();
    int waited;
    waited = 0;
    while (result_bus.valid || search_busy || (consumer_run <= producer_run)) begin
      @(posedge clk);
      waited++;
      if (waited == WAIT_WATCHDOG) begin
        check(0, "events not taken by the search");
        break;
      end
    end
  endtask

  // Waits for the pass in progress to reach its last group
  task automatic wait_last_group();
    int waited;
    waited = 0;
    while (!(u_sweep.state_q == u_sweep.PASS_ISSUE && u_sweep.group_q == GROUPS - 1)) begin
      @(posedge clk);
      waited++;
      if (waited == WAIT_WATCHDOG) begin
        check(0, "no pass reached its last group");
        break;
      end
    end
  endtask

  // Waits for the pass in progress to issue its last read
  task automatic wait_drain();
    int waited;
    waited = 0;
    while (u_sweep.state_q != u_sweep.PASS_DRAIN) begin
      @(posedge clk);
      waited++;
      if (waited == WAIT_WATCHDOG) begin
        check(0, "no pass reached its last read");
        break;
      end
    end
  endtask

  // A skip in the last group, at a random trial or in the last few cycles
  // before the hand-over
  task automatic skip_last_group(int outputs, bit at_end);
    seq_t floor;
    if (at_end) begin
      wait_drain();
      wait_cycles(below(6));
    end else begin
      wait_last_group();
      wait_cycles(below(TRIALS));
    end
    floor = window_bus.reader + seq_t'(outputs);
    aborts_in_last_group++;
    window_bus.skip_request <= 1'b1;
    window_bus.skip_floor   <= floor;
    while (seq_diff(floor, window_bus.reader) > 0) @(posedge clk);
    window_bus.skip_request <= 1'b0;
    @(posedge clk);
  endtask

  // Scales slopes so that the last trial's largest delay reaches about
  // KLIM * reach / 100
  function automatic int slope_limit_for(int klim, int d0, int reach);
    longint limit;
    limit = (longint'(klim) * reach * SLOPE_ONE) / (100 * longint'(d0 + TRIALS));
    if (limit > 65535) limit = 65535;
    return int'(limit);
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  task automatic case_random_delays();
    int klim;
    int d0;
    test_name = "random_delays";
    klim = between(40, 160);
    d0 = between(0, 300);
    ready_percent = 70;
    read_gap_max = 0;
    write_gap_max = 3;
    packet_percent = 90;
    mark_rate = between(0, 8);
    start_run(draw(), klim, d0, slope_limit_for(klim, d0, between(60, 140)));
    produce(klim + 12, PACE_STEADY);
    commit_slopes(window_bus.reader + 6, slope_limit_for(klim, d0, between(60, 140)));
    produce(12, PACE_STEADY);

    // Outputs made due together, swept back to back while the search is slow
    test_name = "back_to_back";
    read_gap_max = 14;
    produce(10, PACE_BURST);
    wait_swept();
    read_gap_max = 0;

    test_name = "last_group_skip";
    produce(4, PACE_BURST);
    skip_last_group(1, 0);
    skip_last_group(2, 0);
    produce(6, PACE_BURST);
    skip_last_group(1, 1);
    skip_last_group(1, 1);
    skip_last_group(1, 1);
    produce(2, PACE_STEADY);
    wait_swept();

    // A restart while a pass is in progress with due outputs behind it
    test_name = "restart_in_pass";
    produce(4, PACE_BURST);
    if (chance(50)) begin
      wait_last_group();
      wait_cycles(below(TRIALS));
    end else begin
      wait_drain();
      wait_cycles(below(6));
    end
    restart_run();
    wait_events();
  endtask

  task automatic case_wrap();
    int klim;
    int d0;
    test_name = "wrap";
    klim = between(8, 24);
    d0 = between(0, 100);
    ready_percent = 90;
    read_gap_max = 0;
    write_gap_max = 1;
    packet_percent = 70;
    mark_rate = 20;
    start_run(32'hFFFF_FF9C, klim, d0, slope_limit_for(klim, d0, between(60, 140)));
    produce(klim + 60, PACE_BURST);
    commit_slopes(32'h0000_0005, slope_limit_for(klim, d0, between(60, 140)));
    produce(70, PACE_BURST);
    wait_swept();
    restart_run();
    wait_events();
  endtask

  task automatic case_pressure();
    test_name = "pressure";
    ready_percent = 20;
    read_gap_max = 0;
    write_gap_max = 0;
    packet_percent = 6;
    mark_rate = 5;
    start_run(draw(), KLIM_MAX_FULL, 4095, 65535);
    produce(RING_BINS + 40, PACE_PRESSURE);
    restart_run();
    wait_events();
  endtask

  task automatic case_limits();
    test_name = "klim_zero";
    ready_percent = 50;
    read_gap_max = 1;
    write_gap_max = 2;
    packet_percent = 100;
    mark_rate = 50;
    start_run(draw(), 0, 0, 65535);
    produce(6, PACE_STEADY);
    wait_swept();
    restart_run();
    wait_events();

    test_name = "far_trials";
    start_run(draw(), between(1, 20), between(0, 4095), 0);
    produce(runs[producer_run].klim + 6, PACE_BURST);
    wait_swept();
    restart_run();
    wait_events();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int seed;

    passed    = 0;
    failed    = 0;
    test_name = "reset";
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      random_state[stream] = RANDOM_START ^ (64'(stream) * STREAM_STEP) ^ (64'(seed) << 20);
    end
    model                = new();
    clamped_expected     = 0;
    clamped_seen         = 0;
    skipped_expected     = 0;
    skipped_seen         = 0;
    discarded_expected   = 0;
    discarded_seen       = 0;
    passes_checked       = 0;
    skips_seen           = 0;
    restarts_seen        = 0;
    passes_clamped       = 0;
    passes_incomplete    = 0;
    aborts_in_last_group = 0;
    stolen_cycles        = 0;
    buffer_wait_cycles   = 0;
    consumer_run         = 0;
    producer_run         = 0;
    consumer_started     = 0;
    expected_next        = '0;
    search_busy          = 0;
    active_copy          = 0;
    epoch                = '0;
    arm_request          = 0;
    arm_boundary         = '0;
    slope_stage_valid    = 0;
    swap_wait            = 0;
    swap_delay           = 0;
    ready_percent        = 100;
    read_gap_max         = 0;
    write_gap_max        = 0;
    packet_percent       = 100;
    value_range          = 32768;
    mark_rate            = 0;
    foreach (slope_copies[copy, channel]) slope_copies[copy][channel] = 0;
    model.epochs[epoch]        = copy_values(active_copy);

    rst_n                      = 1'b0;
    cfg                        = '0;
    restart                    = 1'b0;
    window_bus.running         = 1'b0;
    window_bus.origin          = '0;
    window_bus.newest          = '0;
    window_bus.cleared         = '0;
    window_bus.walk_valid      = 1'b0;
    window_bus.walk_bin        = '0;
    window_bus.walk_incomplete = 1'b0;
    window_bus.skip_request    = 1'b0;
    window_bus.skip_floor      = '0;
    commit_bus.map_pending     = 1'b0;
    commit_bus.slope_pending   = 1'b0;
    commit_bus.boundary        = '0;
    commit_bus.epoch           = '0;
    commit_bus.expect_active   = '0;
    commit_bus.expect_shadow   = '0;
    commit_bus.running         = 1'b0;
    commit_bus.newest          = '0;
    store_bus.write            = 1'b0;
    store_bus.write_address    = '0;
    store_bus.write_mask       = '0;
    store_bus.write_data       = '0;
    result_bus.ready           = 1'b0;
    result_bus.read            = 1'b0;
    result_bus.read_buffer     = 1'b0;
    result_bus.read_trial      = '0;
    result_bus.done            = 1'b0;
    result_bus.done_buffer     = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check(commit_bus.next_output == '0 && !result_bus.valid, "sweep not idle after reset");

    fork
      search_loop();
    join_none

    repeat (RANDOM_RUNS) case_random_delays();
    case_wrap();
    case_pressure();
    case_limits();

    test_name = "totals";
    wait_cycles(8);
    check(clamped_seen == clamped_expected, $sformatf(
          "clamped counter %0d, expected %0d", clamped_seen, clamped_expected));
    check(skipped_seen == skipped_expected, $sformatf(
          "skipped counter %0d, expected %0d", skipped_seen, skipped_expected));
    check(discarded_seen == discarded_expected, $sformatf(
          "discarded outputs %0d, expected %0d", discarded_seen, discarded_expected));
    check(restarts_seen == runs.size(), $sformatf(
          "%0d restart events for %0d runs", restarts_seen, runs.size()));
    check(passes_checked > 0 && skips_seen > 0 && aborts_in_last_group > 0,
          "a case did not reach its events");
    check(discarded_expected > 0 && clamped_expected > 0 && stolen_cycles > 0,
          "no discarded output, clamp or stolen cycle was seen");
    check(buffer_wait_cycles > 0, "no pass waited for a free result buffer");

    $display("dd_sweep: %0d passes checked, %0d with clamps, %0d incomplete", passes_checked,
             passes_clamped, passes_incomplete);
    $display("dd_sweep: %0d skip events (%0d outputs), %0d skips in a last group", skips_seen,
             skipped_expected, aborts_in_last_group);
    $display("dd_sweep: %0d restarts, %0d outputs discarded, %0d stolen read cycles",
             restarts_seen, discarded_expected, stolen_cycles);
    $display("dd_sweep: %0d cycles with a due output waiting for a result buffer",
             buffer_wait_cycles);
    $display("dd_sweep: %0d cycles", cycle);
    check(passed != 0, "no check ran");
    $display("dd_sweep: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("sweep unit test failed");
    $finish;
  end

endmodule
