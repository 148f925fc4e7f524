// =============================================================================
// tb_fdw_tables_tests.svh : directed and random cases of the tables
// =============================================================================

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
function automatic map_entry_t usable_map();
  map_entry_t entry;
  entry               = random_map(model.antennas);
  entry.valid         = 1'b1;
  entry.first_antenna = antenna_t'(below(ANTENNAS - model.antennas + 1));
  return entry;
endfunction

function automatic seq_t next_seq(int step);
  return model.highest + seq_t'(step);
endfunction

task automatic load_pool();
  for (int i = 0; i < POOL_ENTRIES; i++) begin
    write_map(i, usable_map());
    note_written(0, i);
  end
endtask

// Sends packets ahead of H until the armed commit retires, then waits for
// the swap and the copy-back
task automatic finish_commit(map_index_t index);
  longint step;
  int     guard = 0;
  while (model.armed() && guard < 64) begin
    step = serial(model.boundary + seq_t'(model.lag), model.highest);
    if (step > model.jump) step = model.jump;
    if (step < 1) step = 1;
    void'(queue_packet(next_seq(int'(step)), index, 0));
    drain();
    guard++;
  end
  check(!model.armed(), "commit did not retire");
  wait_until_idle();
  run(2);
endtask

task automatic commit_and_verify(seq_t seq, bit rebase, map_index_t index);
  command(seq, rebase);
  finish_commit(index);
  verify_copies(2);
endtask

task automatic quiet(int cycles);
  repeat (cycles) tick();
endtask

// -----------------------------------------------------------------------------
// Clear after reset
// -----------------------------------------------------------------------------
task automatic test_clear();
  int packet;
  test_name = "clear";
  set_registers(16, 1024, 0);

  // Lookups during the clear are unmapped and still move H
  packet = queue_packet(32'h0000_1000, 3, 2);
  packet = queue_packet(32'h0000_1003, 5, 1);
  packet = queue_packet(32'h0000_1001, 3, 0);
  drain();
  check(model.highest_valid && model.highest == 32'h0000_1003, "H not moved during the clear");

  // A table operation waits for the end of the clear
  start_access(TABLE_OP_READ_ACTIVE, 0, 7, '0, '0);
  while (access_active) tick();
  check(model.cleared, "table read completed before the clear finished");
  read_both(0, 0);
  read_both(0, MAP_ENTRIES - 1);
  read_both(1, ANTENNAS - 1);
  wait_until_idle();
endtask

// -----------------------------------------------------------------------------
// First load and commit
// -----------------------------------------------------------------------------
task automatic test_first_commit();
  seq_t boundary;
  test_name = "first_commit";
  set_registers(4, 1024, 0);
  load_pool();
  for (int a = 0; a < ANTENNAS; a++) begin
    write_model(a, random_model());
    note_written(1, a);
  end

  // Packets before B read the active copy, which is still clear
  boundary = next_seq(6);
  command(boundary, 0);
  for (int k = 1; k < 12; k++) void'(queue_packet(next_seq(k), map_index_t'(k % POOL_ENTRIES), 0));
  drain();
  wait_until_idle();
  check(model.epoch == 1, "first commit did not swap");
  verify_copies(4);

  // Both copies hold the load, and traffic reads the new active copy
  for (int k = 1; k < 10; k++) void'(queue_packet(next_seq(1), map_index_t'(k), below(3)));
  drain();
  wait_until_idle();
endtask

// -----------------------------------------------------------------------------
// Commit command on the edge of a lookup at, before and after N
// -----------------------------------------------------------------------------
task automatic test_arm_meets_lookup();
  seq_t boundary;
  int   packet;
  test_name = "arm_meets_lookup";
  set_registers(8, 1024, 0);
  for (int offset = -1; offset <= 1; offset++) begin
    wait_until_idle();
    write_map(offset + 1, usable_map());
    note_written(0, offset + 1);
    wait_apb();
    boundary = next_seq(5);
    packet   = queue_packet(boundary + seq_t'(offset), 0, 0);
    tick();
    command(boundary, 0);
    check(last_command && packets[packet].decided, "command and lookup not on one edge");
    drain();
    // The sequence of N itself, once the commit has moved to H + 1
    void'(queue_packet(boundary, 1, 0));
    drain();
    finish_commit(2);
    void'(queue_packet(boundary, 1, 0));
    drain();
    verify_copies(1);
  end

  // A re-base on the edge of a lookup at N
  wait_until_idle();
  wait_apb();
  boundary = next_seq(40);
  packet   = queue_packet(boundary, 0, 0);
  tick();
  command(boundary, 1);
  drain();
  finish_commit(0);
  verify_copies(1);
endtask

// -----------------------------------------------------------------------------
// Re-base on the edge of a lookup that retires the commit
// -----------------------------------------------------------------------------
task automatic test_rebase_meets_retirement();
  seq_t boundary;
  seq_t rebase_seq;
  test_name = "rebase_meets_retirement";
  set_registers(6, 1024, 0);
  wait_until_idle();
  write_map(4, usable_map());
  note_written(0, 4);
  boundary = next_seq(3);
  command(boundary, 0);
  void'(queue_packet(boundary, 4, 0));
  void'(queue_packet(boundary + 2, 4, 0));
  drain();
  check(model.armed(), "commit retired early");

  // The lookup is decided against the old boundary, then the re-base wins
  rebase_seq = boundary + 200;
  void'(queue_packet(boundary + seq_t'(model.lag), 4, 0));
  tick();
  command(rebase_seq, 1);
  check(model.armed() && model.boundary == rebase_seq && model.highest == rebase_seq - 1,
        "re-base did not replace the retiring commit");
  drain();
  void'(queue_packet(rebase_seq - 1, 4, 0));
  void'(queue_packet(rebase_seq, 4, 0));
  drain();
  finish_commit(4);
  void'(queue_packet(rebase_seq - 1, 4, 0));
  drain();
  verify_copies(1);
endtask

// -----------------------------------------------------------------------------
// Idle retirement and a lookup on the same edge
// -----------------------------------------------------------------------------
// The header is queued when the count stands at IDLE - 2, so that its
// request ends in the cycle in which the count would reach IDLE.
task automatic meet_idle(seq_t seq, map_index_t index);
  int guard = 0;
  while (model.idle_count != model.idle_limit - 2 && guard < 4 * model.idle_limit) begin
    tick();
    guard++;
  end
  void'(queue_packet(seq, index, 0));
  drain();
endtask

task automatic test_idle_meets_lookup();
  localparam int IDLE = 40;
  seq_t boundary;
  seq_t stale_seq;
  int   count_before;
  int   held;
  test_name = "idle_meets_lookup";
  set_registers(16, 1024, IDLE);
  wait_until_idle();

  // A count that reached IDLE before the arm retires at the next edge
  quiet(IDLE + 10);
  write_map(5, usable_map());
  note_written(0, 5);
  quiet(IDLE + 10);
  count_before = model.retire_idle;
  command(next_seq(1), 0);
  tick();
  check(model.retire_idle == count_before + 1,
        "armed commit not retired by an idle count already at IDLE");
  wait_until_idle();
  verify_copies(1);

  // The shortest idle times retire at the first edge after the arm
  for (int idle = 1; idle <= 2; idle++) begin
    set_registers(16, 1024, idle);
    count_before = model.retire_idle;
    command(next_seq(1), 0);
    tick();
    check(model.retire_idle == count_before + 1, $sformatf("IDLE %0d did not retire at once", idle
          ));
    wait_until_idle();
  end
  set_registers(16, 1024, IDLE);

  // A lookup on the edge restarts the count, so it does not retire
  void'(queue_packet(next_seq(1), 5, 0));
  drain();
  stale_seq = model.retired - 1;
  boundary  = next_seq(1);
  command(boundary, 0);
  count_before = model.idle_met_lookup;
  meet_idle(model.highest, 5);
  check(model.idle_met_lookup == count_before + 1 && model.armed(),
        "lookup did not meet the idle edge");

  // A stale header on that edge also restarts it
  count_before = model.idle_met_lookup;
  meet_idle(stale_seq, 5);
  check(model.idle_met_lookup == count_before + 1 && model.armed(),
        "stale header did not meet the idle edge");

  // A sequence error does not restart it, and the commit retires
  count_before = model.idle_met_seq_error;
  meet_idle(model.highest + seq_t'(model.jump) + 10, 5);
  check(model.idle_met_seq_error == count_before + 1,
        "sequence error did not meet the idle retirement");
  wait_until_idle();

  // A packet of epoch E in flight holds the count
  boundary = next_seq(2);
  void'(queue_header(next_seq(1), 5));
  queue_payload(packets.size() - 1, 0, 3);
  drain();
  command(boundary, 0);
  input_stall = 1;
  quiet(3 * IDLE);
  check(model.armed(), "idle retirement with a packet in flight");
  input_stall = 0;
  queue_payload(packets.size() - 1, 3, payload_beats() - 3);
  drain();
  wait_state(COMMIT_IDLE, 4 * IDLE);
  wait_until_idle();

  // An unmapped header leaves the in-flight count at the next edge, so the
  // count runs from there
  boundary = next_seq(2);
  command(boundary, 0);
  held = queue_packet(next_seq(1), 900, 0);
  drain();
  check(packets[held].result == LOOKUP_UNMAPPED, "header of entry 900 not unmapped");
  wait_state(COMMIT_IDLE, 4 * IDLE);
  wait_until_idle();
  set_registers(16, 1024, 0);
endtask

// -----------------------------------------------------------------------------
// Stale header after retirement, and the swap waiting for a packet
// -----------------------------------------------------------------------------
task automatic test_stale_and_swap_wait();
  seq_t boundary;
  int   held;
  int   retiring;
  test_name = "stale_and_swap_wait";
  set_registers(4, 1024, 0);
  wait_until_idle();
  write_map(6, usable_map());
  note_written(0, 6);
  write_model(9, random_model());
  note_written(1, 9);
  boundary = next_seq(5);
  command(boundary, 0);

  // A packet of epoch E stops after three beats. The retiring header and a
  // stale one follow straight behind its header
  held = queue_header(boundary - 2, 6);
  queue_payload(held, 0, 3);
  retiring = queue_header(boundary + seq_t'(model.lag), 6);
  void'(queue_header(boundary - 1, 6));
  queue_payload(retiring, 0, payload_beats());
  queue_gap(300);
  queue_payload(held, 3, payload_beats() - 3);
  drain();
  wait_until_idle();
  check(packets[held].decided && packets[held].result == LOOKUP_ACCEPTED,
        "held packet was not accepted");
  verify_copies(1);
endtask

// -----------------------------------------------------------------------------
// Table writes on the swap edge and commands and writes on the edge busy
// clears
// -----------------------------------------------------------------------------
// Writes follow each other with one free cycle while a commit runs, and each
// phase starts them one cycle later.
task automatic writes_through_commit(int phase, int entries);
  seq_t boundary;
  int   held;
  int   guard;
  for (int i = 0; i < entries; i++) begin
    write_map(8 + i, usable_map());
    note_written(0, 8 + i);
  end
  boundary = next_seq(5);
  command(boundary, 0);
  held = queue_header(boundary - 1, 6);
  queue_payload(held, 0, payload_beats() - 1);
  void'(queue_header(boundary + seq_t'(model.lag), 6));
  queue_payload(packets.size() - 1, 0, payload_beats());
  queue_gap(20);
  queue_payload(held, payload_beats() - 1, 1);
  quiet(phase);
  guard = 0;
  while ((model.busy() || input_queue.size() != 0) && guard < 2000) begin
    table_access(TABLE_OP_WRITE, 0, 200, '0, '0);
    guard++;
  end
  wait_until_idle();
  read_both(0, 200);
  verify_copies(0);
endtask

task automatic commands_through_copy(int phase);
  seq_t boundary;
  int   guard;
  for (int i = 0; i < 4; i++) begin
    write_model(20 + i, random_model());
    note_written(1, 20 + i);
  end
  boundary = next_seq(3);
  command(boundary, 0);
  void'(queue_packet(boundary + seq_t'(model.lag), 6, 0));
  wait_state(COMMIT_COPYING, 200);
  quiet(phase);
  guard = 0;
  while (!model.armed() && guard < 2000) begin
    command(next_seq(2), 0);
    guard++;
  end
  check(model.armed(), "no command accepted after the copy-back");
  finish_commit(6);
  verify_copies(0);
endtask

task automatic test_busy_edges();
  test_name = "busy_edges";
  set_registers(4, 1024, 0);
  wait_until_idle();
  for (int phase = 0; phase < 6; phase++) writes_through_commit(phase, phase % 4);
  for (int phase = 0; phase < 2; phase++) commands_through_copy(phase);
endtask

// -----------------------------------------------------------------------------
// Refusals, late commits and re-bases
// -----------------------------------------------------------------------------
task automatic test_refusals();
  seq_t       boundary;
  int         held;
  int         packet;
  map_entry_t entry;
  test_name = "refusals";
  set_registers(8, 300, 0);
  wait_until_idle();

  // Antenna range of a map entry at its limit and one past it
  entry               = usable_map();
  entry.first_antenna = antenna_t'(ANTENNAS - model.antennas);
  write_map(13, entry);
  entry.first_antenna = antenna_t'(ANTENNAS - model.antennas + 1);
  write_map(14, entry);

  // Jump limit, then a late commit
  command(next_seq(301), 0);
  command(next_seq(300), 0);
  check(model.armed(), "commit at H + J refused");
  command(next_seq(4), 0);
  table_access(TABLE_OP_WRITE, 0, 11, usable_map(), '0);
  table_access(TABLE_OP_READ_SHADOW, 0, 11, '0, '0);
  table_access(TABLE_OP_READ_ACTIVE, 0, 11, '0, '0);
  table_access(TABLE_OP_NONE, 0, 11, '0, '0);
  finish_commit(6);
  packet = queue_packet(next_seq(1), 13, 0);
  drain();
  check(packets[packet].result == LOOKUP_ACCEPTED, "entry with A0 + A = 256 not accepted");
  packet = queue_packet(next_seq(1), 14, 0);
  drain();
  check(packets[packet].result == LOOKUP_UNMAPPED, "entry with A0 + A = 257 not unmapped");

  // Sequence limits, exactly at J and K and one past each
  packet = queue_packet(next_seq(300), 13, 0);
  drain();
  check(packets[packet].result != LOOKUP_SEQ_ERROR, "header at H + J is a sequence error");
  packet = queue_packet(next_seq(301), 13, 0);
  drain();
  check(packets[packet].result == LOOKUP_SEQ_ERROR, "header at H + J + 1 accepted");
  packet = queue_packet(next_seq(-BACK_LIMIT), 13, 0);
  drain();
  check(packets[packet].result != LOOKUP_SEQ_ERROR, "header at H - K is a sequence error");
  packet = queue_packet(next_seq(-BACK_LIMIT - 1), 13, 0);
  drain();
  check(packets[packet].result == LOOKUP_SEQ_ERROR, "header at H - K - 1 accepted");
  command(model.highest - 2, 0);
  check(model.armed() && model.boundary == model.highest + 1, "late commit not at H + 1");
  finish_commit(6);

  // Commands while retiring, with a packet of epoch E holding the swap
  boundary = next_seq(5);
  command(boundary, 0);
  held = queue_header(boundary - 1, 6);
  queue_payload(held, 0, 2);
  void'(queue_header(boundary + seq_t'(model.lag), 6));
  queue_payload(packets.size() - 1, 0, payload_beats());
  drain();
  check(model.state == COMMIT_RETIRING, "commit not held in retiring");
  command(next_seq(3), 0);
  command(next_seq(50), 1);
  table_access(TABLE_OP_WRITE, 1, 30, '0, random_model());
  queue_payload(held, 2, payload_beats() - 2);
  drain();
  wait_until_idle();

  // Model index above 255, operation none
  table_access(TABLE_OP_WRITE, 1, 300, '0, random_model());
  table_access(TABLE_OP_READ_ACTIVE, 1, 511, '0, '0);
  table_access(TABLE_OP_READ_SHADOW, 1, 1023, '0, '0);
  table_access(TABLE_OP_NONE, 0, 12, '0, '0);

  // A re-base far behind forgets R, so the old range is not stale
  boundary = model.highest - 5000;
  command(boundary, 1);
  check(model.armed() && !model.retired_valid, "re-base did not forget R");
  void'(queue_packet(boundary - 1, 6, 0));
  drain();
  finish_commit(6);
  void'(queue_packet(boundary - 2, 6, 0));
  void'(queue_packet(boundary + 1, 6, 0));
  drain();
  set_registers(16, 1024, 0);
endtask

// -----------------------------------------------------------------------------
// The back limit forgets the boundary before the sequence wraps
// -----------------------------------------------------------------------------
task automatic test_back_limit();
  localparam longint STEP = 32'h007F_FFFF;
  int count_before;
  test_name = "back_limit";
  set_registers(4, STEP, 0);
  wait_until_idle();
  command(next_seq(2), 0);
  finish_commit(6);
  check(model.retired_valid, "no kept boundary after retirement");

  // Steps of J cross the back limit, then half the sequence space
  count_before = model.boundary_forgotten;
  void'(queue_packet(next_seq(BACK_LIMIT), 6, 0));
  drain();
  void'(queue_packet(next_seq(1), 6, 0));
  drain();
  check(model.boundary_forgotten == count_before + 1, "boundary not forgotten past the back limit");
  for (int k = 0; k < 300; k++) void'(queue_packet(next_seq(int'(STEP) * (k + 1)), 6, 0));
  drain();
  set_registers(16, 1024, 0);
endtask

// -----------------------------------------------------------------------------
// Random interleaving
// -----------------------------------------------------------------------------
function automatic seq_t random_seq();
  int pick;
  if (!model.highest_valid) return seq_t'(draw());
  pick = below(100);
  if (pick < 78) return next_seq(between(-1, 2));
  if (pick < 86) return next_seq(-between(2, 40));
  if (pick < 90) return next_seq(int'(model.jump) + between(1, 40));
  if (pick < 93) return next_seq(-BACK_LIMIT - between(1, 40));
  return next_seq(between(3, 60));
endfunction

task automatic random_apb();
  int   pick;
  int   index;
  bit   table_choice;
  seq_t seq;
  pick = below(100);
  if (verify_shadow.size() != 0 && !model.busy()) begin
    start_access(TABLE_OP_READ_SHADOW, 0, verify_shadow.pop_front(), '0, '0);
  end else if (verify_map.size() != 0 && !model.busy()) begin
    index = verify_map.pop_front();
    verify_shadow.push_back(index);
    start_access(TABLE_OP_READ_ACTIVE, 0, index, '0, '0);
  end else if (pick < 22) begin
    if (model.armed() && chance(100)) begin
      command_pending = 1;
      command_rebase  = 1;
      command_seq     = next_seq(between(-3000, 3000));
    end else begin
      command_pending = 1;
      command_rebase  = chance(60);
      seq             = chance(150) ? next_seq(-between(0, 5)) : next_seq(between(1, 30));
      if (chance(50)) seq = next_seq(int'(model.jump) + between(1, 10));
      command_seq = seq;
    end
  end else begin
    table_choice = below(2);
    index        = table_choice ? below(ANTENNAS) : below(POOL_ENTRIES);
    if (chance(20)) index = table_choice ? between(ANTENNAS, MAP_ENTRIES - 1) : below(MAP_ENTRIES);
    case (below(
        10
    ))
      0, 1, 2, 3, 4, 5: begin
        start_access(TABLE_OP_WRITE, table_choice, index, table_choice ? '0 : random_map(
                     model.antennas), table_choice ? random_model() : '0);
        if (!model.busy() && (table_choice == 0 || index < ANTENNAS))
          note_written(table_choice, index);
      end
      6, 7: start_access(TABLE_OP_READ_ACTIVE, table_choice, index, '0, '0);
      8: start_access(TABLE_OP_READ_SHADOW, table_choice, index, '0, '0);
      default: start_access(TABLE_OP_NONE, 0, index, '0, '0);
    endcase
  end
endtask

task automatic test_random(int cycles, int idle, size_code_e size, int antennas_log2);
  int stall_left;
  int quiet_left;
  int remaining;
  test_name = $sformatf("random_%0d_%0d", idle, antennas_log2);
  wait_until_idle();
  set_size(size);
  set_layout(antennas_log2);
  set_registers(between(0, 24), between(256, 2048), idle);
  stall_left = 0;
  quiet_left = 0;
  remaining  = cycles;
  while (remaining > 0) begin
    remaining--;

    // Input stalls and quiet spells for idle retirement
    if (stall_left > 0) stall_left--;
    else if (chance(4)) stall_left = between(10, 150);
    input_stall = stall_left > 0;
    if (quiet_left > 0) quiet_left--;
    else if (idle != 0 && chance(3)) quiet_left = idle + between(0, 60);
    if (quiet_left == 0 && input_queue.size() < payload_beats()) begin
      void'(queue_packet(random_seq(), map_index_t'(below(POOL_ENTRIES)),
                         below(4) == 0 ? below(6) : 0));
    end

    // Registers that may change at any time
    if (chance(2))
      set_registers(between(0, 24), between(256, 2048), idle == 0 ? 0 : between(idle / 2, idle * 2
                    ));

    if (apb_free() && chance(120)) random_apb();
    tick();
  end
  input_stall = 0;
  drain();
  wait_apb();
  while (model.armed()) finish_commit(0);
  wait_until_idle();
  verify_copies(3);
endtask

// -----------------------------------------------------------------------------
// Reset in the middle of a commit
// -----------------------------------------------------------------------------
task automatic test_reset_mid_commit(commit_state_e state, bit read_all);
  seq_t boundary;
  int   held;
  test_name = $sformatf("reset_in_%s", state.name());
  set_layout(2);
  set_registers(4, 1024, 0);
  wait_until_idle();
  for (int i = 0; i < 8; i++) write_map(i, usable_map());
  for (int i = 0; i < 8; i++) write_model(i, random_model());
  boundary = next_seq(5);
  command(boundary, 0);
  if (state != COMMIT_ARMED) begin
    held = queue_header(boundary - 1, 6);
    queue_payload(held, 0, 2);
    void'(queue_header(boundary + seq_t'(model.lag), 6));
    queue_payload(packets.size() - 1, 0, payload_beats());
    if (state == COMMIT_COPYING) queue_payload(held, 2, payload_beats() - 2);
  end
  wait_state(state, 200);

  // A table read cut by the reset, and another from the first cycle after it
  if (apb_free()) start_access(TABLE_OP_READ_ACTIVE, 1, 3, '0, '0);
  tick();
  reset_unit(3);
  verify_map.delete();
  verify_model.delete();
  start_access(TABLE_OP_READ_ACTIVE, 0, 1, '0, '0);

  // Clear, then every entry of both copies reads zero
  void'(queue_packet(boundary + 2, 6, 0));
  while (access_active) tick();
  check(model.cleared, "table read after reset completed before the clear");
  wait_cleared();
  drain();
  if (read_all) begin
    for (int i = 0; i < MAP_ENTRIES; i++) read_both(0, i);
    for (int i = 0; i < ANTENNAS; i++) read_both(1, i);
  end else begin
    for (int i = 0; i < 16; i++) read_both(0, i);
    for (int i = 0; i < 16; i++) read_both(1, i);
  end

  // A new commit swaps without waiting for packets lost in the reset
  load_pool();
  write_model(0, random_model());
  note_written(1, 0);
  commit_and_verify(next_seq(3), 0, 6);
endtask

// -----------------------------------------------------------------------------
// Sequence of cases
// -----------------------------------------------------------------------------
task automatic run_tests();
  test_clear();
  test_first_commit();
  test_arm_meets_lookup();
  test_rebase_meets_retirement();
  test_idle_meets_lookup();
  test_stale_and_swap_wait();
  test_busy_edges();
  test_refusals();
  test_back_limit();
  test_random(100_000, 0, SIZE_256, 2);
  test_random(100_000, 60, SIZE_256, 3);
  test_random(100_000, 150, SIZE_256, 0);
  test_random(60_000, 40, SIZE_512, 4);
  test_random(60_000, 90, SIZE_1024, 5);
  set_size(SIZE_256);
  test_reset_mid_commit(COMMIT_RETIRING, 1);
  test_reset_mid_commit(COMMIT_COPYING, 0);
  test_reset_mid_commit(COMMIT_ARMED, 0);
  test_name = "closing";

  // Every meeting of the directed cases was reached
  check(model.rebase_met_retirement != 0, "re-base never met a retiring lookup");
  check(model.idle_met_lookup != 0, "lookup never met an idle retirement");
  check(model.idle_met_seq_error != 0, "sequence error never met an idle retirement");
  check(model.boundary_forgotten != 0, "back limit never forgot a boundary");
  check(hit_count("write on the swap edge") != 0, "no table write on the swap edge");
  check(hit_count("active read completing during the copy-back") != 0,
        "no active read during a copy-back");
  check(hit_count("write on the edge busy clears") != 0, "no table write on the edge busy clears");
  check(hit_count("command on the edge busy clears") != 0, "no command on the edge busy clears");
  check(hit_count("stale lookup on the edge after retirement") != 0,
        "no stale lookup on the edge after retirement");
  check(hit_count("command armed and lookup LOOKUP_ACCEPTED") != 0 && hit_count(
        "command late and lookup LOOKUP_ACCEPTED") != 0, "arm on a lookup edge not covered");
endtask
