// =============================================================================
// tb_fdw_tables.sv : unit testbench of the tables and commits
// =============================================================================

module tb_fdw_tables;
  import cpr_fdw_pkg::*;
  import tb_fdw_tables_model_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int DELAY_STAGES = 5;
  localparam int ACCESS_WATCHDOG = 4_096;
  localparam int DRAIN_WATCHDOG = 20_000;
  localparam longint RUN_WATCHDOG = 2_000_000;
  localparam int REPORT_LIMIT = 30;
  localparam int POOL_ENTRIES = 16;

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

  // The whole run is bounded, so a case that stops making progress fails
  always @(posedge clk) begin
    if (cycle == RUN_WATCHDOG) begin
      check(0, $sformatf("watchdog: run not finished after %0d cycles", RUN_WATCHDOG));
      $display("fdw_tables: %0d passed, %0d failed", passed, failed);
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

  // Fixed-seed generator, so that both simulators draw the same stimulus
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

  function automatic bit chance(int percent_tenths);
    return below(1000) < percent_tenths;
  endfunction

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  config_t cfg;

  cpr_fdw_lookup_if lookup_bus ();
  cpr_fdw_model_if model_bus ();
  cpr_fdw_table_if table_bus ();

  cpr_fdw_tables dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .lookup   (lookup_bus),
      .model    (model_bus),
      .table_bus(table_bus)
  );

  // ---------------------------------------------------------------------------
  // Packets and the ingress delay line
  // ---------------------------------------------------------------------------
  typedef struct {
    seq_t           seq;
    map_index_t     index;
    bit             decided;
    lookup_result_e result;
    logic           copy;
    antenna_t       first_antenna;
  } packet_t;

  typedef struct {
    bit valid;
    bit header;
    int packet;
    int beat;
  } slot_t;

  typedef struct {
    longint    due;
    edge_out_t out;
  } expect_t;

  packet_t     packets      [           $];
  slot_t       input_queue  [           $];
  slot_t       line         [DELAY_STAGES];
  expect_t     expect_lookup[           $];
  expect_t     expect_entry [           $];
  bit          input_stall;

  tables_model model;

  function automatic int payload_beats();
    return 1 << payload_log2(cfg.size);
  endfunction

  function automatic void queue_gap(int cycles);
    repeat (cycles) input_queue.push_back('{valid: 0, header: 0, packet: 0, beat: 0});
  endfunction

  function automatic int queue_header(seq_t seq, map_index_t index);
    packet_t packet;
    packet.seq     = seq;
    packet.index   = index;
    packet.decided = 0;
    packets.push_back(packet);
    input_queue.push_back('{valid: 1, header: 1, packet: packets.size() - 1, beat: 0});
    return packets.size() - 1;
  endfunction

  function automatic void queue_payload(int packet, int first, int count);
    for (int b = first; b < first + count; b++) begin
      input_queue.push_back('{valid: 1, header: 0, packet: packet, beat: b});
    end
  endfunction

  function automatic int queue_packet(seq_t seq, map_index_t index, int gap);
    int packet;
    queue_gap(gap);
    packet = queue_header(seq, index);
    queue_payload(packet, 0, payload_beats());
    return packet;
  endfunction

  // ---------------------------------------------------------------------------
  // Control unit stand-in
  // ---------------------------------------------------------------------------
  bit           command_pending;
  bit           command_rebase;
  seq_t         command_seq;
  bit           access_active;
  int           access_gap;
  table_op_e    access_op;
  bit           access_model;
  int           access_index;
  map_entry_t   access_map;
  model_entry_t access_entry;
  longint       access_start;
  bit           access_last_refused;
  map_entry_t   access_last_map;
  model_entry_t access_last_model;

  longint       access_cycles_min   [4];
  longint       access_cycles_max   [4];

  function automatic longint min_of(longint a, longint b);
    return a < b ? a : b;
  endfunction

  function automatic longint max_of(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic bit apb_free();
    return !command_pending && !access_active && access_gap == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Observation and events of the last edge
  // ---------------------------------------------------------------------------
  epoch_t seen_epoch;
  logic   seen_busy;
  logic   seen_cleared;
  logic   seen_done;
  bit     last_command;
  int     hits             [string];
  int     swaps_seen;
  int     commits_armed;
  int     commands_refused;
  int     commands_late;
  int     accesses_refused;
  int     table_reads;
  int     table_writes;

  function automatic void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  function automatic int hit_count(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle: drive, answer, edge, compare
  // ---------------------------------------------------------------------------
  task automatic tick();
    edge_in_t  in;
    edge_out_t out;
    slot_t     stage;
    packet_t   packet;
    int        log2_beats;
    int        beats_per_antenna;
    logic      refused;
    logic      late;
    expect_t   item;
    int        lookup_packet;
    string     outcome;

    in            = '0;
    lookup_packet = -1;

    // Ingress delay line
    for (int k = DELAY_STAGES - 1; k > 0; k--) line[k] = line[k-1];
    line[0] = '{valid: 0, header: 0, packet: 0, beat: 0};
    if (!input_stall && input_queue.size() != 0) line[0] = input_queue.pop_front();

    lookup_bus.req_valid = 1'b0;
    if (line[1].valid && line[1].header) begin
      packet                = packets[line[1].packet];
      lookup_bus.req_valid  = 1'b1;
      lookup_bus.req_source = packet.index[MAP_INDEX_BITS-1:GROUP_BITS];
      lookup_bus.req_group  = packet.index[GROUP_BITS-1:0];
      lookup_bus.req_seq    = packet.seq;
      in.lookup             = 1;
      in.lookup_index       = packet.index;
      in.lookup_seq         = packet.seq;
      lookup_packet         = line[1].packet;
    end

    // Weight path: one model read per antenna, done with the last beat
    model_bus.read_valid = 1'b0;
    model_bus.done       = 1'b0;
    stage                = line[DELAY_STAGES-1];
    if (stage.valid && !stage.header) begin
      packet = packets[stage.packet];
      if (!packet.decided)
        check(0, $sformatf("payload of packet %0d before its lookup", stage.packet));
      if (packet.decided && packet.result == LOOKUP_ACCEPTED) begin
        log2_beats        = payload_log2(cfg.size);
        beats_per_antenna = 1 << (log2_beats - int'(cfg.antennas_log2));
        if (stage.beat % beats_per_antenna == 0) begin
          model_bus.read_valid = 1'b1;
          model_bus.read_copy = packet.copy;
          model_bus.read_antenna = packet.first_antenna + antenna_t'(stage.beat / beats_per_antenna);
          in.read = 1;
          in.read_copy = packet.copy;
          in.read_antenna = model_bus.read_antenna;
        end
        if (stage.beat == payload_beats() - 1) begin
          model_bus.done      = 1'b1;
          model_bus.done_copy = packet.copy;
          in.done             = 1;
          in.done_copy        = packet.copy;
        end
      end
    end

    // Commit command, one cycle
    table_bus.command_valid = 1'b0;
    if (command_pending && rst_n) begin
      table_bus.command_valid  = 1'b1;
      table_bus.command_rebase = command_rebase;
      table_bus.command_seq    = command_seq;
      in.command               = 1;
      in.rebase                = command_rebase;
      in.command_seq           = command_seq;
      command_pending          = 0;
    end

    // Table access, held until done
    if (access_gap > 0) access_gap--;
    table_bus.access_valid       = access_active && rst_n;
    table_bus.access_op          = access_op;
    table_bus.access_model       = access_model;
    table_bus.access_index       = MAP_INDEX_BITS'(access_index);
    table_bus.access_write_map   = access_map;
    table_bus.access_write_model = access_entry;

    #1;
    refused = table_bus.command_refused;
    late    = table_bus.command_late;
    if (access_active && rst_n && table_bus.access_done === 1'b1) begin
      in.access                    = 1;
      in.access_op                 = access_op;
      in.access_model              = access_model;
      in.access_index              = access_index;
      in.write_map                 = access_map;
      in.write_model               = access_entry;
      access_last_refused          = table_bus.access_refused;
      access_last_map              = table_bus.access_read_map;
      access_last_model            = table_bus.access_read_model;
      access_cycles_min[access_op] = min_of(access_cycles_min[access_op], cycle - access_start);
      access_cycles_max[access_op] = max_of(access_cycles_max[access_op], cycle - access_start);
      access_active                = 0;
      access_gap                   = 1;
    end else if (access_active && rst_n && cycle - access_start > ACCESS_WATCHDOG) begin
      check(0, $sformatf(
            "table operation %s not done in %0d cycles", access_op.name(), ACCESS_WATCHDOG));
      access_active = 0;
    end

    @(posedge clk);
    @(negedge clk);

    // Reset edges
    if (!rst_n) begin
      model.edge_number++;
      model.reset();
      expect_lookup.delete();
      expect_entry.delete();
      input_queue.delete();
      foreach (line[k]) line[k] = '{valid: 0, header: 0, packet: 0, beat: 0};
      command_pending = 0;
      access_active   = 0;
      seen_epoch      = '0;
      seen_busy       = 1'b0;
      seen_cleared    = 1'b0;
      seen_done       = 1'b0;
      return;
    end

    // Events the unit shows at this edge
    in.swap_seen       = table_bus.epoch !== seen_epoch;
    in.busy_fall_seen  = seen_busy === 1'b1 && table_bus.commit_busy === 1'b0;
    in.done_pulse_seen = table_bus.commit_done === 1'b1;
    in.cleared_seen    = seen_cleared === 1'b0 && table_bus.cleared === 1'b1;
    if (table_bus.commit_done === 1'b1 && seen_done === 1'b1)
      check(0, "commit done longer than one cycle");
    seen_epoch   = table_bus.epoch;
    seen_busy    = table_bus.commit_busy;
    seen_cleared = table_bus.cleared;
    seen_done    = table_bus.commit_done;

    if (in.access && in.access_op == TABLE_OP_READ_ACTIVE && model.state == COMMIT_COPYING) begin
      hit("active read completing during the copy-back");
    end
    model.step(in, out);
    while (model.errors.size() != 0) check(0, model.errors.pop_front());
    last_command = in.command;
    if (in.swap_seen) swaps_seen++;

    // Meetings on one edge
    if (in.lookup && in.command) begin
      if (out.command_refused) outcome = "refused";
      else if (out.command_late) outcome = "late";
      else outcome = "armed";
      hit({"command ", outcome, " and lookup ", out.result.name()});
    end
    if (in.command && in.busy_fall_seen) hit("command on the edge busy clears");
    if (in.command && in.swap_seen) hit("command on the swap edge");
    if (in.access && in.access_op == TABLE_OP_WRITE && in.swap_seen) hit("write on the swap edge");
    if (in.access && in.access_op == TABLE_OP_WRITE && in.busy_fall_seen) begin
      hit("write on the edge busy clears");
    end
    if (in.access && in.access_op == TABLE_OP_READ_ACTIVE && in.busy_fall_seen) begin
      hit("active read on the edge busy clears");
    end
    if (in.lookup && in.swap_seen) hit("lookup on the swap edge");
    if (in.done && in.swap_seen) begin
      if (in.done_copy == model.active) hit("model done of the new epoch on the swap edge");
      else hit("model done of the old epoch on the swap edge");
    end
    if (out.lookup && out.result == LOOKUP_STALE && model.edge_number == model.retire_edge + 1) begin
      hit("stale lookup on the edge after retirement");
    end

    // Lookup result, three cycles after the request
    if (out.lookup) begin
      packets[lookup_packet].decided       = 1;
      packets[lookup_packet].result        = out.result;
      packets[lookup_packet].copy          = out.copy;
      packets[lookup_packet].first_antenna = out.first_antenna;
      expect_lookup.push_back('{due: model.edge_number + LOOKUP_LATENCY - 1, out: out});
    end
    if (in.read) expect_entry.push_back('{due: model.edge_number + MODEL_LATENCY - 1, out: out});

    if (expect_lookup.size() != 0 && expect_lookup[0].due == model.edge_number) begin
      item = expect_lookup.pop_front();
      check(lookup_bus.rsp_valid === 1'b1, "lookup response missing");
      check(lookup_bus.rsp_result === item.out.result, $sformatf(
            "lookup result %s, expected %s", lookup_bus.rsp_result.name(), item.out.result.name()));
      if (item.out.result == LOOKUP_ACCEPTED) begin
        check(lookup_bus.rsp_copy === item.out.copy && lookup_bus.rsp_epoch === item.out.epoch,
              $sformatf(
              "lookup copy %0d epoch %0d, expected copy %0d epoch %0d",
              lookup_bus.rsp_copy,
              lookup_bus.rsp_epoch,
              item.out.copy,
              item.out.epoch
              ));
        check(
            lookup_bus.rsp_first_antenna === item.out.first_antenna &&
              lookup_bus.rsp_frequency === item.out.frequency,
            $sformatf(
            "lookup entry A0 %0d F0 %0h, expected A0 %0d F0 %0h",
            lookup_bus.rsp_first_antenna,
            lookup_bus.rsp_frequency,
            item.out.first_antenna,
            item.out.frequency
            ));
      end
    end else if (lookup_bus.rsp_valid !== 1'b0) begin
      check(0, "lookup response without a request");
    end

    if (expect_entry.size() != 0 && expect_entry[0].due == model.edge_number) begin
      item = expect_entry.pop_front();
      check(model_bus.entry_valid === 1'b1 && model_bus.entry === item.out.read_entry, $sformatf(
            "model entry %0d %h, expected %h",
            model_bus.entry_valid,
            model_bus.entry,
            item.out.read_entry
            ));
    end else if (model_bus.entry_valid !== 1'b0) begin
      check(0, "model entry without a read");
    end

    // Command answer of the cycle before the edge
    if (in.command) begin
      check(refused === out.command_refused, $sformatf(
            "command N %0d re-base %0d: refused %0d, expected %0d",
            in.command_seq,
            in.rebase,
            refused,
            out.command_refused
            ));
      if (!out.command_refused) begin
        check(late === out.command_late, $sformatf(
              "command N %0d: late %0d, expected %0d", in.command_seq, late, out.command_late));
        commits_armed++;
      end else begin
        commands_refused++;
      end
      if (!out.command_refused && out.command_late) commands_late++;
    end

    // Table access of the cycle before the edge
    if (in.access) begin
      check(access_last_refused === out.access_refused, $sformatf(
            "%s of %s entry %0d: refused %0d, expected %0d",
            in.access_op.name(),
            in.access_model ? "model" : "map",
            in.access_index,
            access_last_refused,
            out.access_refused
            ));
      if (out.access_refused) accesses_refused++;
      if (in.access_op == TABLE_OP_WRITE && !out.access_refused) table_writes++;
      if ((in.access_op == TABLE_OP_READ_ACTIVE || in.access_op == TABLE_OP_READ_SHADOW) &&
          !out.access_refused) begin
        table_reads++;
        if (in.access_model) begin
          check(
              access_last_model === out.read_model ||
                (out.read_alternative && access_last_model === out.read_model_alternative),
              $sformatf(
              "%s of model entry %0d: %h, expected %h",
              in.access_op.name(),
              in.access_index,
              access_last_model,
              out.read_model
              ));
        end else begin
          check(
              access_last_map === out.read_map ||
                (out.read_alternative && access_last_map === out.read_map_alternative),
              $sformatf(
              "%s of map entry %0d: %h, expected %h",
              in.access_op.name(),
              in.access_index,
              access_last_map,
              out.read_map
              ));
        end
      end
    end

    // Status after the edge
    check(
        table_bus.highest_valid === model.highest_valid &&
          (!model.highest_valid || table_bus.highest === model.highest),
        $sformatf(
        "H %0d valid %0d, expected %0d valid %0d",
        table_bus.highest,
        table_bus.highest_valid,
        model.highest,
        model.highest_valid
        ));
    check(table_bus.boundary === model.boundary, $sformatf(
          "B %0d, expected %0d", table_bus.boundary, model.boundary));
    check(
        table_bus.epoch === model.epoch && table_bus.commit_armed === model.armed() &&
          table_bus.commit_busy === model.busy() && table_bus.cleared === model.cleared,
        $sformatf(
        "epoch %0d armed %0d busy %0d cleared %0d, expected %0d %0d %0d %0d",
        table_bus.epoch,
        table_bus.commit_armed,
        table_bus.commit_busy,
        table_bus.cleared,
        model.epoch,
        model.armed(),
        model.busy(),
        model.cleared
        ));
  endtask

  task automatic run(int cycles);
    repeat (cycles) tick();
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus tasks
  // ---------------------------------------------------------------------------
  task automatic set_registers(int lag, longint jump, int idle);
    cfg.lag          = LAG_BITS'(lag);
    cfg.jump         = JUMP_BITS'(jump);
    cfg.idle         = IDLE_BITS'(idle);
    model.lag        = lag;
    model.jump       = jump;
    model.idle_limit = idle;
  endtask

  task automatic set_size(size_code_e size);
    cfg.size      = size;
    model.payload = 1 << payload_log2(size);
  endtask

  task automatic set_layout(int antennas_log2);
    cfg.antennas_log2 = log2_t'(antennas_log2);
    model.antennas    = 1 << antennas_log2;
  endtask

  task automatic wait_apb();
    while (!apb_free()) tick();
  endtask

  task automatic command(seq_t seq, bit rebase);
    wait_apb();
    command_pending = 1;
    command_rebase  = rebase;
    command_seq     = seq;
    tick();
    access_gap = 1;
  endtask

  task automatic start_access(table_op_e op, bit model_table, int index, map_entry_t map_value,
                              model_entry_t model_value);
    access_active = 1;
    access_op     = op;
    access_model  = model_table;
    access_index  = index;
    access_map    = map_value;
    access_entry  = model_value;
    access_start  = cycle;
  endtask

  task automatic table_access(table_op_e op, bit model_table, int index, map_entry_t map_value,
                              model_entry_t model_value);
    wait_apb();
    start_access(op, model_table, index, map_value, model_value);
    while (access_active) tick();
  endtask

  function automatic map_entry_t random_map(int antennas);
    map_entry_t entry;
    entry.valid         = chance(880);
    entry.first_antenna = antenna_t'(below(ANTENNAS - antennas + 1));
    if (antennas > 1 && chance(80)) begin
      entry.first_antenna = antenna_t'(ANTENNAS - antennas + between(1, antennas - 1));
    end
    entry.frequency = {8'(draw()), 32'(draw())};
    return entry;
  endfunction

  function automatic model_entry_t random_model();
    model_entry_t entry;
    entry.gain          = gain_t'(draw());
    entry.phase         = phase_t'(draw());
    entry.reference_seq = seq_t'(draw());
    entry.rate          = rate_t'(draw());
    entry.delay         = delay_t'({12'(draw()), 32'(draw())});
    return entry;
  endfunction

  task automatic write_map(int index, map_entry_t entry);
    table_access(TABLE_OP_WRITE, 0, index, entry, '0);
  endtask

  task automatic write_model(int index, model_entry_t entry);
    table_access(TABLE_OP_WRITE, 1, index, '0, entry);
  endtask

  // Both copies of one entry; the model checks the data
  task automatic read_both(bit model_table, int index);
    table_access(TABLE_OP_READ_ACTIVE, model_table, index, '0, '0);
    table_access(TABLE_OP_READ_SHADOW, model_table, index, '0, '0);
  endtask

  task automatic wait_until_idle();
    int waited = 0;
    while (model.busy() || input_queue.size() != 0 || expect_lookup.size() != 0 ||
           expect_entry.size() != 0 || line_busy() || !apb_free()) begin
      tick();
      waited++;
      if (waited > DRAIN_WATCHDOG) begin
        check(0, $sformatf(
              "watchdog: not idle after %0d cycles, state %s", DRAIN_WATCHDOG, model.state.name()));
        input_stall = 0;
        return;
      end
    end
  endtask

  function automatic bit line_busy();
    foreach (line[k]) if (line[k].valid) return 1;
    return 0;
  endfunction

  task automatic drain();
    int waited = 0;
    while (input_queue.size() != 0 || line_busy() || expect_lookup.size() != 0) begin
      tick();
      waited++;
      if (waited > DRAIN_WATCHDOG) begin
        check(0, $sformatf("watchdog: input not drained after %0d cycles", DRAIN_WATCHDOG));
        input_stall = 0;
        return;
      end
    end
    run(4);
  endtask

  task automatic reset_unit(int cycles);
    rst_n = 1'b0;
    run(cycles);
    rst_n = 1'b1;
  endtask

  task automatic wait_cleared();
    int waited = 0;
    while (!model.cleared) begin
      tick();
      waited++;
      if (waited > 2 * CLEAR_CYCLES) begin
        check(0, "clear after reset never finished");
        return;
      end
    end
  endtask

  task automatic wait_state(commit_state_e state, int limit);
    int waited = 0;
    while (model.state != state) begin
      tick();
      waited++;
      if (waited > limit) begin
        check(0, $sformatf("state %s not reached in %0d cycles", state.name(), limit));
        return;
      end
    end
  endtask

  // Entries written since the previous commit, read in both copies once the
  // commit has finished
  int verify_map   [$];
  int verify_model [$];
  int verify_shadow[$];

  task automatic note_written(bit model_table, int index);
    if (model_table) verify_model.push_back(index);
    else verify_map.push_back(index);
  endtask

  task automatic verify_copies(int extra);
    while (verify_shadow.size() != 0) begin
      table_access(TABLE_OP_READ_SHADOW, 0, verify_shadow.pop_front(), '0, '0);
    end
    while (verify_map.size() != 0) read_both(0, verify_map.pop_front());
    while (verify_model.size() != 0) read_both(1, verify_model.pop_front());
    repeat (extra) begin
      read_both(0, below(MAP_ENTRIES));
      read_both(1, below(ANTENNAS));
    end
  endtask

  `include "tb_fdw_tables_tests.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int        seed;
    table_op_e operation;

    passed       = 0;
    failed       = 0;
    test_name    = "reset";
    random_state = 64'h9E37_79B9_7F4A_7C15;
    if ($value$plusargs("seed=%d", seed)) random_state ^= 64'(seed) << 20;
    model            = new();
    rst_n            = 1'b0;
    cfg              = '0;
    cfg.version      = 8'h01;
    cfg.shift        = 5'd17;
    input_stall      = 0;
    command_pending  = 0;
    access_active    = 0;
    access_gap       = 0;
    seen_epoch       = '0;
    seen_busy        = 1'b0;
    seen_cleared     = 1'b0;
    seen_done        = 1'b0;
    swaps_seen       = 0;
    commits_armed    = 0;
    commands_refused = 0;
    commands_late    = 0;
    accesses_refused = 0;
    table_reads      = 0;
    table_writes     = 0;
    foreach (access_cycles_min[op]) begin
      access_cycles_min[op] = ACCESS_WATCHDOG;
      access_cycles_max[op] = 0;
    end
    foreach (line[k]) line[k] = '{valid: 0, header: 0, packet: 0, beat: 0};
    lookup_bus.req_valid         = 1'b0;
    lookup_bus.req_source        = '0;
    lookup_bus.req_group         = '0;
    lookup_bus.req_seq           = '0;
    model_bus.read_valid         = 1'b0;
    model_bus.read_copy          = 1'b0;
    model_bus.read_antenna       = '0;
    model_bus.done               = 1'b0;
    model_bus.done_copy          = 1'b0;
    table_bus.command_valid      = 1'b0;
    table_bus.command_rebase     = 1'b0;
    table_bus.command_seq        = '0;
    table_bus.access_valid       = 1'b0;
    table_bus.access_op          = TABLE_OP_NONE;
    table_bus.access_model       = 1'b0;
    table_bus.access_index       = '0;
    table_bus.access_write_map   = '0;
    table_bus.access_write_model = '0;
    set_size(SIZE_256);
    set_registers(16, 1024, 65536);
    set_layout(2);
    @(negedge clk);
    reset_unit(RESET_CYCLES);

    run_tests();

    $display("fdw_tables: %0d commits armed, %0d late, %0d refused, %0d swaps, %0d done",
             commits_armed, commands_late, commands_refused, swaps_seen, model.commits_done);
    $display("fdw_tables: %0d retired by lookup, %0d by idle time, %0d re-bases of an armed commit",
             model.retire_lookup, model.retire_idle, model.rebase_replaced);
    $display("fdw_tables: lookups %0d accepted, %0d sequence error, %0d stale, %0d unmapped",
             model.results[LOOKUP_ACCEPTED], model.results[LOOKUP_SEQ_ERROR],
             model.results[LOOKUP_STALE], model.results[LOOKUP_UNMAPPED]);
    $display("fdw_tables: %0d table writes, %0d reads, %0d accesses refused", table_writes,
             table_reads, accesses_refused);
    $display(
        "fdw_tables: longest copy-back %0d cycles, swap at most %0d edges after the last packet",
        model.copy_cycles_max, model.swap_wait_max);
    $display("fdw_tables: clear finished %0d edges after the last reset edge", model.clear_seen);
    $display("fdw_tables: busy cleared with commit done %0d times, one edge after it %0d times",
             model.busy_lag[0], model.busy_lag[1]);
    for (int op = 0; op < 4; op++) begin
      operation = table_op_e'(op);
      $display("fdw_tables: %s held access_valid %0d to %0d cycles", operation.name(),
               access_cycles_min[op] + 1, access_cycles_max[op] + 1);
    end
    foreach (hits[name]) $display("fdw_tables: meeting %s seen %0d times", name, hits[name]);
    $display("fdw_tables: %0d cycles", cycle);
    check(passed != 0, "no check ran");
    $display("fdw_tables: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tables unit test failed");
    $finish;
  end

endmodule
