// =============================================================================
// tb_dd_tables.sv : unit testbench of the dedispersion tables and commits
// =============================================================================

module tb_dd_tables;
  import cpr_dd_pkg::*;
  import tb_dd_tables_model_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int OP_LIMIT = 16;
  localparam int OP_WATCHDOG = 4_096;
  localparam int WAIT_WATCHDOG = 40_000;
  localparam longint RUN_WATCHDOG = 3_000_000;
  localparam int REPORT_LIMIT = 30;
  localparam int POOL_ENTRIES = 24;
  localparam int KLIM_TB = 6;
  localparam int RANDOM_SEEDS = 8;
  localparam int RANDOM_ACTIONS = 1_500;
  localparam int GROUP_INDEX_BITS = $clog2(GROUPS);

  // ---------------------------------------------------------------------------
  // Clock, results, random numbers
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

  // The whole run is bounded, so a case that stops making progress fails
  always @(posedge clk) begin
    if (cycle == RUN_WATCHDOG) begin
      check(0, $sformatf("watchdog: run not finished after %0d cycles", RUN_WATCHDOG));
      $display("dd_tables: %0d passed, %0d failed", passed, failed);
      $error("tables unit test failed");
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

  // Fixed-seed generator, so that every simulator draws the same stimulus
  logic [63:0] random_state;

  function automatic int unsigned draw();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 7);
    random_state = random_state ^ (random_state << 17);
    return random_state[31:0];
  endfunction

  function automatic int below(int limit);
    return (limit <= 1) ? 0 : int'(draw() % limit);
  endfunction

  function automatic int between(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  config_t cfg;
  events_t events;

  cpr_dd_lookup_if lookup_bus ();
  cpr_dd_gain_if gain_bus ();
  cpr_dd_slope_if #(
      .BANKS     (BANKS),
      .GROUP_BITS(GROUP_INDEX_BITS)
  ) slope_bus ();
  cpr_dd_commit_if commit_bus ();
  cpr_dd_table_if table_bus ();

  cpr_dd_tables #(
      .CHANNELS(CHANNELS),
      .BANKS   (BANKS)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .lookup(lookup_bus),
      .gains (gain_bus),
      .slopes(slope_bus),
      .commit(commit_bus),
      .access(table_bus),
      .events(events)
  );

  tables_model model;

  // ---------------------------------------------------------------------------
  // What the next cycle drives, set by the cases and the background
  // ---------------------------------------------------------------------------
  typedef struct {
    bit     copy;
    longint due;
    bit     ingress;
  } flight_t;

  bit                drive_lookup;
  map_index_t        drive_index;
  seq_t              drive_seq;
  bit                drive_ingress_release;
  bit                drive_ingress_copy;
  bit                drive_bins_release;
  bit                drive_bins_copy;
  bit                drive_restart;
  bit                drive_command;
  bit                drive_rebase;
  bit                drive_commit;
  seq_t              drive_commit_seq;
  bit                drive_op;
  table_op_e         drive_op_kind;
  table_id_e         drive_table;
  int                drive_op_index;
  logic       [31:0] drive_op_data;

  // Background traffic and time base
  bit                lookups_on;
  bit                reads_on;
  bit                releases_on;
  bit                timebase_auto;
  int                lookup_gap;
  int                gap_min;
  int                gap_max;
  int                far_percent;
  bit                running;
  seq_t              newest;
  seq_t              next_output;
  seq_t              sender_seq;
  flight_t           in_flight             [$];
  int                pool                  [$];

  // APB and its bookkeeping
  bit                op_busy;
  longint            op_start;
  bit                op_slow_allowed;
  int                op_latency_max;
  bit                command_busy;
  bit                op_last_error;
  logic       [31:0] op_last_data;
  int                hits                  [string];
  int                arm_pulses;

  function automatic void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Background stimulus of one cycle
  // ---------------------------------------------------------------------------
  function automatic seq_t pick_seq();
    int r;
    if (!model.highest_valid) return sender_seq;
    r = below(100);
    if (r < 60) return model.highest + 1;
    if (r < 75) return model.highest + seq_t'(between(-3, 0));
    if (r < 80) return model.highest + seq_t'(between(2, 6));
    if (r < 80 + far_percent) return model.highest + seq_t'(cfg.jump) + seq_t'(between(1, 1 << 20));
    if (r < 80 + 2 * far_percent) return model.highest - seq_t'(BACK_LIMIT + between(1, 100000));
    if (r < 82 + 2 * far_percent) return model.highest + seq_t'(cfg.jump);
    if (r < 84 + 2 * far_percent) return model.highest - seq_t'(BACK_LIMIT);
    return model.highest;
  endfunction

  function automatic void background();
    int   pick;
    seq_t target;

    // Lookups, one header per packet
    if (lookups_on && !drive_lookup) begin
      if (lookup_gap > 0) begin
        lookup_gap--;
      end else begin
        drive_lookup = 1;
        drive_index = map_index_t
            '((pool.size() != 0 && chance(90)) ? pool[below(pool.size())] : below(MAP_ENTRIES));
        drive_seq = pick_seq();
        sender_seq = drive_seq + 1;
        lookup_gap = between(gap_min, gap_max);
      end
    end

    // Releases, at most one of each kind a cycle
    if (releases_on) begin
      for (int k = 0; k < in_flight.size(); k++) begin
        if (in_flight[k].due <= model.edge_number) begin
          if (in_flight[k].ingress && !drive_ingress_release) begin
            drive_ingress_release = 1;
            drive_ingress_copy    = in_flight[k].copy;
            in_flight.delete(k);
            k--;
          end else if (!in_flight[k].ingress && !drive_bins_release) begin
            drive_bins_release = 1;
            drive_bins_copy    = in_flight[k].copy;
            in_flight.delete(k);
            k--;
          end
        end
      end
    end

    // Gain reads of the bins and slope reads of the sweep
    if (reads_on && chance(30)) begin
      target           = model.highest - seq_t'(below(5));
      gain_bus.read    = 1'b1;
      gain_bus.channel = 8'(below(CHANNELS));
      gain_bus.shadow  = model.map_pending && serial(target, model.boundary) >= 0;
      if (model.map_copying() && chance(20)) gain_bus.shadow = 1'b1;
    end
    if (reads_on && chance(30)) begin
      target           = next_output + seq_t'(below(3));
      slope_bus.read   = 1'b1;
      slope_bus.group  = GROUP_INDEX_BITS'(below(GROUPS));
      slope_bus.shadow = model.slope_pending && serial(target, model.boundary) >= 0;
      if (model.slope_copying() && chance(20)) slope_bus.shadow = 1'b1;
    end

    // Time base of the bins and the sweep
    if (timebase_auto && running && model.highest_valid) begin
      target = model.highest - seq_t'(OPEN_BINS);
      if (serial(target, newest) > 0) begin
        pick = below(100);
        if (pick < 10) newest = target;
        else if (pick < 60) newest = newest + 1;
      end
      if (serial(newest, next_output) >= KLIM_TB && chance(25)) next_output = next_output + 1;
      // A sweep far behind skips
      if (serial(newest, next_output) > 8 * KLIM_TB) next_output = newest - seq_t'(KLIM_TB);
    end
  endfunction

  function automatic void clear_drive();
    drive_lookup          = 0;
    drive_ingress_release = 0;
    drive_bins_release    = 0;
    drive_restart         = 0;
    drive_command         = 0;
    drive_op              = 0;
    gain_bus.read         = 1'b0;
    slope_bus.read        = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle: drive, sample the answers, edge, model, compare
  // ---------------------------------------------------------------------------
  task automatic tick();
    edge_in_t       in;
    lookup_expect_t lookup_item;
    gain_expect_t   gain_item;
    slope_expect_t  slope_item;
    bit             match;

    background();

    lookup_bus.req_valid     = drive_lookup;
    lookup_bus.req_index     = drive_index;
    lookup_bus.req_seq       = drive_seq;
    lookup_bus.release_valid = drive_ingress_release;
    lookup_bus.release_copy  = drive_ingress_copy;
    gain_bus.release_valid   = drive_bins_release;
    gain_bus.release_copy    = drive_bins_copy;
    table_bus.restart        = drive_restart;
    table_bus.command_valid  = drive_command;
    table_bus.command_rebase = drive_rebase;
    table_bus.command_commit = drive_commit;
    table_bus.commit_seq     = drive_commit_seq;
    table_bus.op_valid       = drive_op;
    table_bus.op             = drive_op_kind;
    table_bus.table_id       = drive_table;
    table_bus.index          = MAP_INDEX_BITS'(drive_op_index);
    table_bus.write_data[0]  = drive_op_data;
    table_bus.write_data[1]  = 32'(draw());
    commit_bus.running       = running;
    commit_bus.newest        = newest;
    commit_bus.next_output   = next_output;

    in.lookup                = drive_lookup;
    in.lookup_index          = drive_index;
    in.lookup_seq            = drive_seq;
    in.ingress_release       = drive_ingress_release;
    in.ingress_release_copy  = drive_ingress_copy;
    in.bins_release          = drive_bins_release;
    in.bins_release_copy     = drive_bins_copy;
    in.gain_read             = gain_bus.read;
    in.gain_channel          = int'(gain_bus.channel);
    in.gain_shadow           = gain_bus.shadow;
    in.slope_read            = slope_bus.read;
    in.slope_group           = int'(slope_bus.group);
    in.slope_shadow          = slope_bus.shadow;
    in.running               = running;
    in.newest                = newest;
    in.next_output           = next_output;
    in.channels_log2         = int'(cfg.channels_log2);
    in.jump                  = longint'(cfg.jump);
    in.restart               = drive_restart;
    in.command               = drive_command;
    in.command_rebase        = drive_rebase;
    in.command_commit        = drive_commit;
    in.command_seq           = drive_commit_seq;

    #1;
    in.op_done           = table_bus.op_done === 1'b1;
    in.op                = drive_op_kind;
    in.table_id          = drive_table;
    in.op_index          = drive_op_index;
    in.op_data           = drive_op_data;
    in.op_error_seen     = table_bus.op_error === 1'b1;
    in.read_data_seen    = table_bus.read_data[0];
    in.command_done_seen = table_bus.command_done === 1'b1;
    in.refused_seen      = table_bus.command_refused === 1'b1;
    in.late_seen         = table_bus.command_late === 1'b1;
    in.events_seen       = events;
    if (rst_n && table_bus.op_done === 1'b1) begin
      check(op_busy, "operation done without a request");
      check(table_bus.read_data[1] === '0, "second staging word of a read not zero");
      if (!op_slow_allowed) begin
        check(cycle - op_start <= OP_LIMIT, $sformatf(
              "%s of %s took %0d cycles", drive_op_kind.name(), drive_table.name(), cycle - op_start
              ));
      end
      if (cycle - op_start > op_latency_max && !op_slow_allowed) begin
        op_latency_max = int'(cycle - op_start);
      end
      op_last_error = table_bus.op_error;
      op_last_data  = table_bus.read_data[0];
      op_busy       = 0;
    end
    if (rst_n && table_bus.command_done === 1'b1) command_busy = 0;
    if (rst_n && (model.map_copying() || model.slope_copying() || !model.cleared)) begin
      op_slow_allowed = 1;
    end

    @(posedge clk);
    @(negedge clk);
    clear_drive();

    if (!rst_n) begin
      model.edge_number++;
      model.reset();
      in_flight.delete();
      op_busy      = 0;
      command_busy = 0;
      running      = 0;
      newest       = '0;
      next_output  = '0;
      return;
    end

    model.step(in);
    while (model.errors.size() != 0) check(0, model.errors.pop_front());
    if (in.op_done) check(1, "operation answered");

    // Lookup response, LOOKUP_LATENCY cycles after the request
    if (model.lookup_queue.size() != 0 && model.lookup_queue[0].due == model.edge_number) begin
      lookup_item = model.lookup_queue.pop_front();
      check(lookup_bus.rsp_valid === 1'b1 && lookup_bus.rsp_result === lookup_item.result,
            $sformatf(
            "lookup %0d %s, expected %s",
            lookup_bus.rsp_valid,
            lookup_bus.rsp_result.name(),
            lookup_item.result.name()
            ));
      if (lookup_item.result == LOOKUP_ACCEPTED) begin
        check(
            lookup_bus.rsp_base === lookup_item.base && lookup_bus.rsp_copy === lookup_item.copy
              && lookup_bus.rsp_counted === lookup_item.counted,
            $sformatf(
            "lookup base %0d copy %0d counted %0d, expected %0d %0d %0d",
            lookup_bus.rsp_base,
            lookup_bus.rsp_copy,
            lookup_bus.rsp_counted,
            lookup_item.base,
            lookup_item.copy,
            lookup_item.counted
            ));
        // A packet that is not counted is never released
        if (lookup_item.counted) begin
          in_flight.push_back('{copy: lookup_item.copy, due: model.edge_number + between(1, 40),
                              ingress: chance(10)});
        end
        if (!running) begin
          running     = 1;
          newest      = lookup_item.seq - seq_t'(1);
          next_output = lookup_item.seq;
        end
      end
    end else begin
      check(lookup_bus.rsp_valid === 1'b0, "lookup response without a request");
    end
    if (lookup_bus.rsp_valid === 1'b1 && lookup_bus.rsp_result !== LOOKUP_ACCEPTED) begin
      check(lookup_bus.rsp_counted === 1'b0, "counted response that is not accepted");
    end

    // Gain and slope reads, GAIN_LATENCY and SLOPE_LATENCY after the request
    if (model.gain_queue.size() != 0 && model.gain_queue[0].due == model.edge_number) begin
      gain_item = model.gain_queue.pop_front();
      match = gain_bus.entry === gain_item.entry;
      if (!match && gain_item.either && gain_bus.entry === gain_item.other) begin
        match = 1;
        model.either_reads++;
      end
      check(match, $sformatf("gain %h, expected %h", gain_bus.entry, gain_item.entry));
    end
    if (model.slope_queue.size() != 0 && model.slope_queue[0].due == model.edge_number) begin
      slope_item = model.slope_queue.pop_front();
      for (int b = 0; b < BANKS; b++) begin
        match = slope_bus.slopes[b] === slope_item.slopes[b];
        if (!match && slope_item.either[b] && slope_bus.slopes[b] === slope_item.other[b]) begin
          match = 1;
          model.either_reads++;
        end
        check(match, $sformatf(
              "slope bank %0d %h, expected %h", b, slope_bus.slopes[b], slope_item.slopes[b]));
      end
    end

    compare_status();
  endtask

  function automatic void compare_status();
    check(commit_bus.arm === model.arm_pulse, $sformatf(
          "commit arm %0d, expected %0d", commit_bus.arm, model.arm_pulse));
    if (commit_bus.arm === 1'b1) arm_pulses++;
    check(
        table_bus.busy === model.busy && table_bus.armed === (model.map_pending ||
          model.slope_pending) && commit_bus.map_pending === model.map_pending &&
          commit_bus.slope_pending === model.slope_pending,
        $sformatf(
        "busy %0d armed %0d pending %0d %0d, expected %0d %0d %0d %0d",
        table_bus.busy,
        table_bus.armed,
        commit_bus.map_pending,
        commit_bus.slope_pending,
        model.busy,
        model.map_pending || model.slope_pending,
        model.map_pending,
        model.slope_pending
        ));
    check(table_bus.h_valid === model.highest_valid && table_bus.highest === model.highest,
          $sformatf(
          "H %0d valid %0d, expected %0d valid %0d",
          table_bus.highest,
          table_bus.h_valid,
          model.highest,
          model.highest_valid
          ));
    check(
        table_bus.boundary === model.boundary && commit_bus.boundary === model.boundary &&
          table_bus.epoch === model.epoch && commit_bus.epoch === model.epoch,
        $sformatf(
        "B %0d E %0d, expected %0d %0d",
        table_bus.boundary,
        table_bus.epoch,
        model.boundary,
        model.epoch
        ));
    check(table_bus.cleared === model.cleared && table_bus.early === model.early, $sformatf(
          "cleared %0d early %0d, expected %0d %0d",
          table_bus.cleared,
          table_bus.early,
          model.cleared,
          model.early
          ));
    check(table_bus.expect_active === expect_t'(model.expect_of(model.map_active
          )) && commit_bus.expect_active === table_bus.expect_active, $sformatf(
          "active EXPECT %0d, expected %0d",
          table_bus.expect_active,
          model.expect_of(
              model.map_active
          )
          ));
    if (!model.map_copying()) begin
      check(table_bus.expect_shadow === expect_t'(model.expect_of(!model.map_active
            )) && commit_bus.expect_shadow === table_bus.expect_shadow, $sformatf(
            "shadow EXPECT %0d, expected %0d",
            table_bus.expect_shadow,
            model.expect_of(
                !model.map_active
            )
            ));
    end
  endfunction

  task automatic run(int cycles);
    repeat (cycles) tick();
  endtask

  // ---------------------------------------------------------------------------
  // APB stand-in: one operation or command at a time
  // ---------------------------------------------------------------------------
  task automatic table_op(table_op_e op, table_id_e table_id, int index, logic [31:0] data);
    int waited = 0;
    drive_op        = 1;
    drive_op_kind   = op;
    drive_table     = table_id;
    drive_op_index  = index;
    drive_op_data   = data;
    op_busy         = 1;
    op_start        = cycle;
    op_slow_allowed = !model.cleared;
    tick();
    while (op_busy) begin
      tick();
      waited++;
      if (waited > OP_WATCHDOG) begin
        check(0, $sformatf("%s of %s %0d not done", op.name(), table_id.name(), index));
        op_busy = 0;
      end
    end
    tick();
  endtask

  task automatic command(bit rebase, bit commit, seq_t seq);
    int waited = 0;
    drive_command    = 1;
    drive_rebase     = rebase;
    drive_commit     = commit;
    drive_commit_seq = seq;
    command_busy     = 1;
    tick();
    while (command_busy) begin
      tick();
      waited++;
      if (waited > OP_WATCHDOG) begin
        check(0, "command not done");
        command_busy = 0;
      end
    end
  endtask

  // The bins and the sweep leave the time base at the restart edge
  task automatic restart_pulse();
    drive_restart = 1;
    tick();
    timebase_restart();
  endtask

  function automatic void timebase_restart();
    running     = 0;
    newest      = '0;
    next_output = '0;
  endfunction

  task automatic commit(seq_t seq);
    command(0, 1, seq);
  endtask

  task automatic rebase();
    command(1, 0, '0);
    timebase_restart();
  endtask

  function automatic logic [31:0] map_word(bit valid, int base);
    return {valid, 23'd0, 8'(base)};
  endfunction

  function automatic logic [31:0] usable_map();
    int packet_channels = 1 << cfg.channels_log2;
    return map_word(1, packet_channels * below(CHANNELS / packet_channels));
  endfunction

  function automatic logic [31:0] random_map();
    int r = below(100);
    if (r < 80) return usable_map();
    if (r < 90) return map_word(0, below(256));
    return map_word(1, below(256));
  endfunction

  task automatic write_map(int index, logic [31:0] word);
    table_op(TABLE_OP_WRITE, TABLE_MAP, index, word);
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (model.busy) begin
      tick();
      waited++;
      if (waited > WAIT_WATCHDOG) begin
        check(0, $sformatf("commit not done after %0d cycles", WAIT_WATCHDOG));
        return;
      end
    end
  endtask

  task automatic wait_cleared();
    while (!model.cleared) tick();
  endtask

  task automatic wait_quiet();
    int waited = 0;
    lookups_on = 0;
    while (in_flight.size() != 0 || model.lookup_queue.size() != 0) begin
      tick();
      waited++;
      if (waited > WAIT_WATCHDOG) begin
        check(0, "packets not released");
        return;
      end
    end
    run(2);
  endtask

  // Reads every written entry of both copies
  task automatic verify_tables(int maps, int channels);
    for (int k = 0; k < maps; k++) begin
      table_op(TABLE_OP_READ_ACTIVE, TABLE_MAP, pool[k%pool.size()], '0);
      if (!model.busy) table_op(TABLE_OP_READ_SHADOW, TABLE_MAP, pool[k%pool.size()], '0);
    end
    for (int k = 0; k < channels; k++) begin
      int channel = below(CHANNELS);
      table_op(TABLE_OP_READ_ACTIVE, TABLE_GAIN, channel, '0);
      table_op(TABLE_OP_READ_ACTIVE, TABLE_SLOPE, channel, '0);
      if (!model.busy) begin
        table_op(TABLE_OP_READ_SHADOW, TABLE_GAIN, channel, '0);
        table_op(TABLE_OP_READ_SHADOW, TABLE_SLOPE, channel, '0);
      end
    end
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    run(RESET_CYCLES);
    rst_n = 1'b1;
  endtask

  `include "tb_dd_tables_tests.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int seed;

    passed       = 0;
    failed       = 0;
    test_name    = "reset";
    random_state = 64'h2545_F491_4F6C_DD1D;
    if ($value$plusargs("seed=%d", seed)) random_state ^= 64'(seed) << 24;
    model              = new();
    cfg                = '0;
    cfg.jump           = JUMP_BITS'(64);
    cfg.channels_log2  = log2_t'(2);
    rst_n              = 1'b0;
    lookups_on         = 0;
    reads_on           = 0;
    releases_on        = 1;
    timebase_auto      = 1;
    lookup_gap         = 0;
    gap_min            = 9;
    gap_max            = 14;
    far_percent        = 2;
    sender_seq         = 32'h0001_0000;
    op_busy            = 0;
    command_busy       = 0;
    op_latency_max     = 0;
    arm_pulses         = 0;
    op_slow_allowed    = 0;
    drive_index        = '0;
    drive_seq          = '0;
    drive_ingress_copy = 0;
    drive_bins_copy    = 0;
    drive_rebase       = 0;
    drive_commit       = 0;
    drive_commit_seq   = '0;
    drive_op_kind      = TABLE_OP_NONE;
    drive_table        = TABLE_MAP;
    drive_op_index     = 0;
    drive_op_data      = '0;
    gain_bus.read      = 1'b0;
    gain_bus.channel   = '0;
    gain_bus.shadow    = 1'b0;
    slope_bus.read     = 1'b0;
    slope_bus.group    = '0;
    slope_bus.shadow   = 1'b0;
    clear_drive();
    timebase_restart();
    @(negedge clk);
    reset_unit();

    run_tests();

    $display("dd_tables: lookups %0d accepted, %0d sequence error, %0d unmapped",
             model.results[LOOKUP_ACCEPTED], model.results[LOOKUP_SEQ_ERROR],
             model.results[LOOKUP_UNMAPPED]);
    $display("dd_tables: %0d commits armed, %0d late, %0d immediate, %0d early, %0d refused",
             model.commits_armed, model.commits_late, model.commits_immediate, model.commits_early,
             model.commits_refused);
    $display("dd_tables: %0d map swaps, %0d slope swaps, %0d commits done", model.map_swaps,
             model.slope_swaps, model.commits_done);
    $display("dd_tables: %0d arm pulses, %0d accepted lookups not counted in flight", arm_pulses,
             model.lookups_exempt);
    check(arm_pulses == model.commits_armed, $sformatf(
          "%0d arm pulses for %0d commits armed", arm_pulses, model.commits_armed));
    $display("dd_tables: %0d table operations, %0d refused, longest %0d cycles outside a copy",
             model.ops_done, model.ops_refused, op_latency_max);
    $display("dd_tables: longest copy-back %0d cycles after the later swap", model.copy_cycles_max);
    $display("dd_tables: %0d reads met the copy-back and took either value", model.either_reads);
    foreach (model.meetings[name]) begin
      $display("dd_tables: meeting %s seen %0d times", name, model.meetings[name]);
    end
    foreach (hits[name]) $display("dd_tables: case %s seen %0d times", name, hits[name]);
    $display("dd_tables: %0d cycles", cycle);
    check(passed != 0, "no check ran");
    $display("dd_tables: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tables unit test failed");
    $finish;
  end

endmodule
