// =============================================================================
// tb_dd_tables_tests.svh : directed and random cases of the tables
// =============================================================================

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
task automatic load_pool();
  pool.delete();
  for (int k = 0; k < POOL_ENTRIES; k++) begin
    pool.push_back(k * 37 % MAP_ENTRIES);
    write_map(pool[k], usable_map());
  end
  for (int k = 0; k < 8; k++) begin
    table_op(TABLE_OP_WRITE, TABLE_GAIN, below(CHANNELS), 32'(draw()));
    table_op(TABLE_OP_WRITE, TABLE_SLOPE, below(CHANNELS), 32'(draw()));
  end
endtask

// Good traffic until H has reached the target
task automatic advance_to(seq_t target);
  int waited = 0;
  lookups_on  = 1;
  far_percent = 0;
  while (!model.highest_valid || serial(
      model.highest, target
  ) < 0) begin
    tick();
    waited++;
    if (waited > WAIT_WATCHDOG) begin
      check(0, "H did not reach its target");
      break;
    end
  end
  lookups_on = 0;
endtask

// Traffic until the commit is done. With no usable map entry the time base
// never starts, and only a restart completes the commit.
task automatic finish_commit();
  int waited = 0;
  lookups_on    = 1;
  timebase_auto = 1;
  while (model.busy) begin
    tick();
    waited++;
    if (waited == WAIT_WATCHDOG / 4 && !running && model.slope_pending) begin
      hit("commit completed by a restart, no packet accepted");
      restart_pulse();
    end
    if (waited > WAIT_WATCHDOG) begin
      check(0, $sformatf(
            "commit not done under traffic, running %0d pending %0d %0d B %0d H %0d newest %0d next %0d flight %0d %0d active %0d",
            running,
            model.map_pending,
            model.slope_pending,
            model.boundary,
            model.highest,
            newest,
            next_output,
            model.flight[0],
            model.flight[1],
            model.map_active
            ));
      break;
    end
  end
  lookups_on = 0;
endtask

// One lookup of the pool in the next cycle
function automatic void one_lookup(seq_t seq);
  drive_lookup = 1;
  drive_index  = map_index_t'(pool[below(pool.size())]);
  drive_seq    = seq;
endfunction

// -----------------------------------------------------------------------------
// Clear after reset
// -----------------------------------------------------------------------------
task automatic test_clear();
  test_name = "clear";
  one_lookup(32'h0000_1000);
  run(12);
  one_lookup(32'h0000_1005);
  run(12);
  check(model.highest_valid && model.highest == 32'h0000_1005, "H not moved during the clear");
  check(model.results[LOOKUP_UNMAPPED] == 2, "lookups during the clear not unmapped");

  // A table operation and a command wait for the end of the clear
  table_op(TABLE_OP_READ_ACTIVE, TABLE_MAP, 5, '0);
  check(model.cleared && op_last_data == '0, "table read done before the clear or not zero");
  check(!model.busy, "unexpected commit");
  table_op(TABLE_OP_READ_SHADOW, TABLE_GAIN, CHANNELS - 1, '0);
  table_op(TABLE_OP_READ_ACTIVE, TABLE_SLOPE, 0, '0);
  table_op(TABLE_OP_READ_SHADOW, TABLE_MAP, MAP_ENTRIES - 1, '0);
endtask

task automatic test_command_during_clear();
  test_name = "command_during_clear";
  reset_unit();
  drive_command    = 1;
  drive_rebase     = 1;
  drive_commit     = 1;
  drive_commit_seq = 32'h0000_0100;
  command_busy     = 1;
  tick();
  while (command_busy) tick();
  check(model.cleared && model.commits_immediate != 0, "held commit not immediate after the clear");
  wait_idle();
endtask

// -----------------------------------------------------------------------------
// First load and a commit before the first packet
// -----------------------------------------------------------------------------
task automatic test_first_commit();
  epoch_t epoch_before;
  test_name = "first_commit";
  rebase();
  load_pool();
  epoch_before = model.epoch;
  commit(32'h0000_2000);
  check(model.epoch == epoch_before + 1'b1 && !model.map_pending && !model.slope_pending,
        "commit before the first packet did not swap at once");
  hit("commit before the first packet");
  wait_idle();
  verify_tables(POOL_ENTRIES, 8);
  sender_seq = 32'h0000_2000;
endtask

// -----------------------------------------------------------------------------
// Commit arm and lookup on one edge: the lookup first
// -----------------------------------------------------------------------------
task automatic test_arm_meets_lookup();
  seq_t highest;
  test_name = "arm_meets_lookup";
  advance_to(sender_seq + 3);
  wait_quiet();
  highest = model.highest;

  // N equal to the header of the same edge: late, B = n + 1
  one_lookup(highest + 1);
  commit(highest + 1);
  check(model.boundary == highest + 2 && model.commits_late != 0,
        "commit on the edge of a lookup of N not late");
  finish_commit();
  wait_quiet();

  // N one past the header of the same edge: not late
  highest = model.highest;
  one_lookup(highest + 1);
  commit(highest + 2);
  check(model.boundary == highest + 2, "commit one past the lookup of its edge moved");
  finish_commit();
  wait_quiet();
endtask

// -----------------------------------------------------------------------------
// Releases and a lookup on one edge
// -----------------------------------------------------------------------------
task automatic test_releases_meet_lookup();
  test_name   = "releases_meet_lookup";
  releases_on = 0;
  advance_to(model.highest + 4);
  run(4);
  while (model.lookup_queue.size() != 0) tick();
  for (int round = 0; round < 4; round++) begin
    one_lookup(model.highest + 1);
    run(4);
    one_lookup(model.highest + 1);
    run(4);
  end
  while (in_flight.size() >= 2) begin
    drive_ingress_release = 1;
    drive_ingress_copy    = in_flight[0].copy;
    drive_bins_release    = 1;
    drive_bins_copy       = in_flight[1].copy;
    in_flight.delete(0);
    in_flight.delete(0);
    one_lookup(model.highest + 1);
    run(10);
  end
  releases_on = 1;
  wait_quiet();
endtask

// -----------------------------------------------------------------------------
// DD2: a far-ahead and a far-behind header, then a commit within its bound
// -----------------------------------------------------------------------------
task automatic test_far_headers();
  seq_t   highest;
  seq_t   target;
  longint armed_at;
  longint limit;
  int     errors_before;
  test_name = "far_headers";
  advance_to(model.highest + 10);
  wait_quiet();
  highest       = model.highest;
  errors_before = model.results[LOOKUP_SEQ_ERROR];
  one_lookup(highest + 32'h4000_0000);
  run(10);
  one_lookup(highest - 32'd5000);
  run(10);
  one_lookup(highest + seq_t'(cfg.jump) + 1);
  run(10);
  one_lookup(highest - seq_t'(BACK_LIMIT) - 1);
  run(10);
  check(model.highest == highest && model.results[LOOKUP_SEQ_ERROR] == errors_before + 4,
        "far headers moved H or were not sequence errors");

  // The limits themselves are good headers
  one_lookup(highest - seq_t'(BACK_LIMIT));
  run(10);
  check(model.highest == highest, "header K behind moved H");

  // The commit arms at N, not late, and completes once the time base
  // passes B and the sweep passes B - 1
  target = highest + 8;
  commit(target);
  armed_at = cycle;
  check(model.boundary == target, "commit after far headers armed late");
  limit = (8 + OPEN_BINS + KLIM_TB + 8) * 4 * (gap_max + 1) + COPY_BASE;
  finish_commit();
  check(cycle - armed_at <= limit, $sformatf(
        "commit after far headers took %0d cycles, limit %0d", cycle - armed_at, limit));
  hit("commit after far headers");
  wait_quiet();
endtask

// -----------------------------------------------------------------------------
// DD3: restarts with a commit armed before and after the map swap
// -----------------------------------------------------------------------------
task automatic test_restart_before_map_swap(bit by_command);
  epoch_t epoch_before;
  int     early_before;
  test_name = by_command ? "rebase_before_map_swap" : "disable_before_map_swap";
  advance_to(model.highest + 3);
  table_op(TABLE_OP_WRITE, TABLE_GAIN, below(CHANNELS), 32'(draw()));
  table_op(TABLE_OP_WRITE, TABLE_SLOPE, below(CHANNELS), 32'(draw()));
  write_map(pool[below(pool.size())], usable_map());
  commit(model.highest + 1000);
  run(20);
  check(model.map_pending && model.slope_pending, "commit not armed");
  epoch_before = model.epoch;
  early_before = model.commits_early;
  if (by_command) rebase();
  else restart_pulse();
  check(
      !model.map_pending && !model.slope_pending && model.epoch == epoch_before + 1'b1 &&
        model.early && model.commits_early == early_before + 1,
      "restart before the map swap did not complete the commit early");
  wait_idle();
  hit("restart before the map swap");
  verify_tables(4, 4);
  sender_seq = 32'h0100_0000 + seq_t'(below(1000));
endtask

task automatic test_restart_after_map_swap(bit by_command);
  epoch_t epoch_before;
  int     waited = 0;
  test_name = by_command ? "rebase_after_map_swap" : "disable_after_map_swap";
  advance_to(model.highest + 3);
  table_op(TABLE_OP_WRITE, TABLE_SLOPE, below(CHANNELS), 32'(draw()));
  table_op(TABLE_OP_WRITE, TABLE_GAIN, below(CHANNELS), 32'(draw()));
  commit(model.highest + 4);

  // Traffic until the map swap, the sweep held back
  timebase_auto = 0;
  lookups_on    = 1;
  while (model.map_pending && waited < WAIT_WATCHDOG) begin
    if (running && serial(model.highest - seq_t'(OPEN_BINS), newest) > 0) newest = newest + 1;
    tick();
    waited++;
  end
  lookups_on = 0;
  check(!model.map_pending && model.slope_pending, "map swap not taken alone");
  run(5);
  epoch_before = model.epoch;
  if (by_command) rebase();
  else restart_pulse();
  check(!model.slope_pending && model.early && model.epoch == epoch_before + 1'b1,
        "restart after the map swap did not take the slope swap early");
  timebase_auto = 1;
  wait_idle();
  hit("restart after the map swap");
  wait_quiet();
endtask

// -----------------------------------------------------------------------------
// A restart on the edge of a swap: that swap taken, the other early
// -----------------------------------------------------------------------------
task automatic test_restart_on_swap_edge();
  epoch_t epoch_before;
  seq_t   target;
  test_name = "restart_on_swap_edge";

  // On the map swap: the slope swap is taken early
  advance_to(model.highest + 3);
  target = model.highest + 6;
  commit(target);
  timebase_auto = 0;
  advance_to(target + 6);
  wait_quiet();
  check(model.map_pending, "map swap taken too soon");
  newest       = target - 1;
  epoch_before = model.epoch;
  restart_pulse();
  check(
      !model.map_pending && !model.slope_pending && model.early &&
        model.epoch == epoch_before + 1'b1,
      "restart on the map swap edge");
  timebase_auto = 1;
  wait_idle();

  // On the slope swap, the map swap already taken: not early
  sender_seq = 32'h0200_0000;
  advance_to(sender_seq + 3);
  target = model.highest + 5;
  commit(target);
  timebase_auto = 0;
  advance_to(target + 6);
  wait_quiet();
  newest = target + 2;
  run(3);
  check(!model.map_pending && model.slope_pending, "map swap not taken before the slope swap");
  next_output  = target;
  epoch_before = model.epoch;
  restart_pulse();
  check(!model.slope_pending && !model.early && model.epoch == epoch_before + 1'b1,
        "restart on the slope swap edge flagged early");
  timebase_auto = 1;
  wait_idle();

  // On both swaps at once: neither is early
  sender_seq = 32'h0280_0000;
  advance_to(sender_seq + 3);
  target = model.highest + 5;
  commit(target);
  timebase_auto = 0;
  advance_to(target + 6);
  wait_quiet();
  check(model.map_pending && model.slope_pending, "swaps taken too soon");
  newest       = target - 1;
  next_output  = target;
  epoch_before = model.epoch;
  restart_pulse();
  check(
      !model.map_pending && !model.slope_pending && !model.early &&
        model.epoch == epoch_before + 1'b1,
      "restart on both swap edges flagged early");
  timebase_auto = 1;
  wait_idle();
  sender_seq = 32'h0300_0000;
endtask

// -----------------------------------------------------------------------------
// A lagging source around a map swap
// -----------------------------------------------------------------------------
// A pool entry usable in both map copies, so that every lookup of it is
// accepted whichever copy it reads
function automatic int usable_index();
  foreach (pool[k]) begin
    if (model.entry_usable(
            model.map_table[0][pool[k]], int'(cfg.channels_log2)
        ) && model.entry_usable(
            model.map_table[1][pool[k]], int'(cfg.channels_log2)
        )) begin
      return pool[k];
    end
  end
  return -1;
endfunction

task automatic accepted_lookup(int index, seq_t seq);
  drive_lookup = 1;
  drive_index  = map_index_t'(index);
  drive_seq    = seq;
  run(LOOKUP_LATENCY + 1);
endtask

task automatic bins_release_first();
  drive_bins_release = 1;
  drive_bins_copy    = in_flight[0].copy;
  in_flight.delete(0);
  tick();
endtask

task automatic test_lagging_source();
  seq_t start;
  seq_t target;
  int   index;
  int   exempt_before;
  int   flight_before;
  bit   old_copy;
  test_name = "lagging_source";
  advance_to(model.highest + 3);
  wait_quiet();
  index = usable_index();
  check(index >= 0, "no map entry usable in both copies");
  if (index < 0) return;
  check(running, "time base not running");

  // The commit waits for bin B - 1 with one counted packet of the active copy
  releases_on   = 0;
  timebase_auto = 0;
  start         = model.highest;
  target        = start + 4;
  commit(target);
  check(model.map_pending && serial(newest, target - 1) < 0, "commit not waiting for bin B - 1");
  old_copy = model.map_active;
  accepted_lookup(index, start + 1);
  check(model.flight[old_copy] == 1 && in_flight.size() == 1,
        "lookup before bin B - 1 closed not counted");
  accepted_lookup(index, target);
  accepted_lookup(index, target + 1);
  check(model.flight[!old_copy] == 2, "lookups past the boundary not counted on the shadow");

  // Bin B - 1 closes while the first packet is still in flight
  newest = target - 1;
  tick();
  check(model.map_pending, "map swap taken with a packet in flight");

  // Late packets of a lagging source are not counted and hold nothing
  exempt_before = model.lookups_exempt;
  flight_before = model.flight[old_copy];
  accepted_lookup(index, start + 2);
  accepted_lookup(index, target - 1);
  accepted_lookup(index, start - 3);
  check(
      model.lookups_exempt == exempt_before + 3 && model.flight[old_copy] == flight_before
          && in_flight.size() == 3,
      "late lookups after bin B - 1 closed counted in flight");
  check(model.map_pending, "map swap taken with a counted packet in flight");

  // The release of the counted packet alone lets the swap through
  bins_release_first();
  check(!model.map_pending && model.map_active != old_copy,
        "map swap not taken at the release of the last counted packet");
  hit("lagging source around a map swap");

  // After the swap a late lookup is counted again, on the new active copy
  accepted_lookup(index, start + 2);
  check(model.flight[!old_copy] == 3 && model.lookups_exempt == exempt_before + 3,
        "late lookup after the map swap not counted");
  releases_on   = 1;
  timebase_auto = 1;
  finish_commit();
  wait_quiet();
  check(model.flight[0] == 0 && model.flight[1] == 0, "counts not back to zero");
endtask

// -----------------------------------------------------------------------------
// Commit arm pulse: every accepted arm, none for a refused command
// -----------------------------------------------------------------------------
task automatic test_arm_pulse();
  int pulses_before;
  test_name = "arm_pulse";

  // Immediate commit after a re-base
  rebase();
  pulses_before = arm_pulses;
  commit(sender_seq);
  check(arm_pulses == pulses_before + 1 && !model.map_pending && model.busy,
        "immediate commit without one arm pulse");

  // Refused while busy: no pulse
  commit(sender_seq + 100);
  check(model.commits_refused != 0 && arm_pulses == pulses_before + 1,
        "refused commit gave an arm pulse");
  wait_idle();

  // Re-base and commit in one command: one pulse, immediate
  command(1, 1, sender_seq);
  timebase_restart();
  check(arm_pulses == pulses_before + 2, "re-base with commit without one arm pulse");
  wait_idle();

  // A commit that waits for its swaps
  advance_to(sender_seq + 3);
  commit(model.highest + 3);
  check(arm_pulses == pulses_before + 3 && model.map_pending,
        "pending commit without an arm pulse");
  run(4);
  check(arm_pulses == pulses_before + 3, "arm pulse longer than one cycle");
  finish_commit();
  wait_quiet();
  hit("arm pulse of an immediate, a re-based and a pending commit");
endtask

// -----------------------------------------------------------------------------
// Table operations during a commit, and refusals
// -----------------------------------------------------------------------------
task automatic test_operations_during_commit();
  test_name = "operations_during_commit";
  advance_to(model.highest + 3);
  commit(model.highest + 200);
  table_op(TABLE_OP_WRITE, TABLE_MAP, pool[0], usable_map());
  check(op_last_error, "map write during a commit not refused");
  table_op(TABLE_OP_WRITE, TABLE_GAIN, 3, 32'h1234);
  table_op(TABLE_OP_WRITE, TABLE_SLOPE, 3, 32'h1234);
  table_op(TABLE_OP_READ_SHADOW, TABLE_GAIN, 3, '0);
  check(op_last_error, "shadow read during a commit not refused");
  table_op(TABLE_OP_READ_ACTIVE, TABLE_GAIN, 3, '0);
  check(!op_last_error, "active read during a commit refused");
  commit(model.highest + 300);
  check(model.commits_refused != 0, "commit during a commit not refused");
  command(1, 1, model.highest + 5);
  hit("re-base and commit in one command while busy");

  // Refusals that do not depend on a commit
  wait_idle();
  table_op(TABLE_OP_WRITE, TABLE_GAIN, CHANNELS, 32'h1);
  table_op(TABLE_OP_READ_ACTIVE, TABLE_SLOPE, MAP_ENTRIES - 1, '0);
  table_op(TABLE_OP_WRITE, TABLE_MEAN, 1, 32'h1);
  table_op(TABLE_OP_READ_SHADOW, TABLE_MEAN, 1, '0);
  table_op(TABLE_OP_READ_ACTIVE, TABLE_MEAN, 1, '0);
  table_op(TABLE_OP_READ_ACTIVE, TABLE_MEAN, CHANNELS, '0);
  table_op(TABLE_OP_NONE, TABLE_MAP, 1, '0);
  table_op(TABLE_OP_NONE, TABLE_SLOPE, 1, '0);
  sender_seq = 32'h0400_0000;
endtask

// -----------------------------------------------------------------------------
// Gain reads of the copy that the copy-back writes
// -----------------------------------------------------------------------------
task automatic test_gain_read_meets_copy();
  int waited = 0;
  test_name = "gain_read_meets_copy";
  rebase();
  for (int channel = 0; channel < 64; channel++) begin
    table_op(TABLE_OP_WRITE, TABLE_GAIN, channel, 32'(draw()));
    table_op(TABLE_OP_WRITE, TABLE_SLOPE, channel, 32'(draw()));
  end
  reads_on = 0;
  commit(32'h0500_0000);
  check(model.busy && !model.map_pending, "commit not copying");
  while (model.busy && waited < WAIT_WATCHDOG) begin
    gain_bus.read    = chance(60);
    gain_bus.channel = 8'(below(64));
    gain_bus.shadow  = chance(70);
    slope_bus.read   = chance(60);
    slope_bus.group  = GROUP_INDEX_BITS'(below(2));
    slope_bus.shadow = chance(70);
    tick();
    waited++;
  end
  check(model.meetings.exists("gain read of an entry the copy-back is writing"),
        "no gain read met the copy-back");
  reads_on = 1;
  verify_tables(2, 16);
  sender_seq = 32'h0500_0000;
endtask

// -----------------------------------------------------------------------------
// Random sequences
// -----------------------------------------------------------------------------
task automatic random_action();
  int   r;
  int   index;
  seq_t target;
  r = below(100);
  if (r < 22) begin
    write_map(chance(85) ? pool[below(pool.size())] : below(MAP_ENTRIES), random_map());
  end else if (r < 34) begin
    index = chance(95) ? below(CHANNELS) : between(CHANNELS, MAP_ENTRIES - 1);
    table_op(TABLE_OP_WRITE, TABLE_GAIN, index, 32'(draw()));
  end else if (r < 46) begin
    index = chance(95) ? below(CHANNELS) : between(CHANNELS, MAP_ENTRIES - 1);
    table_op(TABLE_OP_WRITE, TABLE_SLOPE, index, 32'(draw()));
  end else if (r < 66) begin
    index = below(3);
    table_op(chance(50) ? TABLE_OP_READ_ACTIVE : TABLE_OP_READ_SHADOW, table_id_e'(index),
             index == 0 ? pool[below(pool.size())] : below(CHANNELS), '0);
  end else if (r < 80) begin
    target = model.highest_valid ? model.highest + seq_t'(between(-3, 30)) : sender_seq;
    commit(target);
  end else if (r < 82) begin
    if (chance(50)) rebase();
    else restart_pulse();
    if (chance(30)) sender_seq = seq_t'(draw());
  end else if (r < 83) begin
    command(1, 1, seq_t'(draw()));
    timebase_restart();
  end else if (r < 84) begin
    table_op(table_op_e'(below(4)), TABLE_MEAN, below(CHANNELS + 4), '0);
  end else begin
    run(between(1, 40));
  end
endtask

task automatic test_random(int seed, int actions);
  test_name    = $sformatf("random_%0d", seed);
  random_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 32);
  cfg.jump     = JUMP_BITS'(chance(50) ? 64 : 1024);
  lookups_on   = 1;
  reads_on     = 1;
  far_percent  = 3;
  gap_min      = 9;
  gap_max      = 16;
  repeat (actions) random_action();
  finish_commit();
  wait_quiet();
  verify_tables(POOL_ENTRIES, 16);
endtask

// -----------------------------------------------------------------------------
// Order of the cases
// -----------------------------------------------------------------------------
task automatic run_tests();
  test_clear();
  test_command_during_clear();
  test_first_commit();
  reads_on = 1;
  test_arm_meets_lookup();
  test_releases_meet_lookup();
  test_far_headers();
  test_restart_before_map_swap(1);
  test_restart_before_map_swap(0);
  test_restart_after_map_swap(1);
  test_restart_after_map_swap(0);
  test_restart_on_swap_edge();
  test_lagging_source();
  test_arm_pulse();
  test_operations_during_commit();
  test_gain_read_meets_copy();

  // The layout changes only while disabled, which is a restart
  for (int seed = 1; seed <= RANDOM_SEEDS; seed++) begin
    restart_pulse();
    cfg.channels_log2 = log2_t'(seed % 4);
    test_random(seed, RANDOM_ACTIONS);
  end
endtask
