// =============================================================================
// tb_dd_tables_model_pkg.sv : reference model of the dedispersion tables
// =============================================================================

package tb_dd_tables_model_pkg;
  import cpr_dd_pkg::*;

  localparam int CHANNELS = CHANNELS_FULL;
  localparam int BANKS = BANKS_FULL;
  localparam int GROUPS = CHANNELS / BANKS;
  localparam int CLEAR_CYCLES = MAP_ENTRIES;
  localparam int COPY_BASE = 64;
  localparam int COPY_PER_ENTRY = 4;
  localparam int SWAP_TOLERANCE = 4;

  // ---------------------------------------------------------------------------
  // One rising edge: what was driven in the cycle before it, and the answers
  // the unit showed combinationally in that cycle
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          lookup;
    map_index_t  lookup_index;
    seq_t        lookup_seq;
    bit          ingress_release;
    bit          ingress_release_copy;
    bit          bins_release;
    bit          bins_release_copy;
    bit          gain_read;
    int          gain_channel;
    bit          gain_shadow;
    bit          slope_read;
    int          slope_group;
    bit          slope_shadow;
    bit          running;
    seq_t        newest;
    seq_t        next_output;
    int          channels_log2;
    longint      jump;
    bit          restart;
    bit          command;
    bit          command_rebase;
    bit          command_commit;
    seq_t        command_seq;
    bit          op_done;
    table_op_e   op;
    table_id_e   table_id;
    int          op_index;
    logic [31:0] op_data;
    bit          op_error_seen;
    logic [31:0] read_data_seen;
    bit          command_done_seen;
    bit          refused_seen;
    bit          late_seen;
    events_t     events_seen;
  } edge_in_t;

  // Registered outputs expected some edges later
  typedef struct {
    longint         due;
    seq_t           seq;
    lookup_result_e result;
    logic [7:0]     base;
    logic           copy;
    bit             counted;
  } lookup_expect_t;

  typedef struct {
    longint      due;
    gain_entry_t entry;
    bit          either;
    gain_entry_t other;
  } gain_expect_t;

  typedef struct {
    longint due;
    slope_t slopes[BANKS];
    slope_t other[BANKS];
    bit     either[BANKS];
  } slope_expect_t;

  function automatic longint serial(input seq_t a, input seq_t b);
    return longint'(seq_diff(a, b));
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  class tables_model;
    // Tables, by physical copy
    map_entry_t     map_table         [          2] [MAP_ENTRIES];
    gain_entry_t    gain_table        [          2] [   CHANNELS];
    slope_t         slope_table       [          2] [   CHANNELS];
    bit             map_dirty         [MAP_ENTRIES];
    bit             gain_dirty        [   CHANNELS];
    bit             slope_dirty       [   CHANNELS];
    int             expect_cached     [          2];
    bit             expect_stale      [          2];

    // Commit state
    bit             map_active;
    bit             slope_active;
    bit             map_pending;
    bit             slope_pending;
    bit             busy;
    bit             early;
    bit             arm_pulse;
    epoch_t         epoch;
    bit             highest_valid;
    seq_t           highest;
    seq_t           boundary;
    int             flight            [          2];
    bit             takeback;
    bit             takeback_copy;
    bit             held;
    bit             held_rebase;
    bit             held_commit;
    seq_t           held_seq;
    bit             cleared;

    // Edges and bounds
    longint         edge_number;
    longint         reset_edge;
    longint         map_swap_edge;
    longint         slope_swap_edge;
    longint         last_swap_edge;
    int             dirty_at_swap;
    bit             reported_copy;
    int             copy_cycles_max;

    // Expected registered outputs
    lookup_expect_t lookup_queue      [          $];
    gain_expect_t   gain_queue        [          $];
    slope_expect_t  slope_queue       [          $];

    // Counts for the summary
    int             results           [          3];
    int             commits_armed;
    int             commits_late;
    int             commits_refused;
    int             commits_immediate;
    int             commits_early;
    int             commits_done;
    int             lookups_exempt;
    int             map_swaps;
    int             slope_swaps;
    int             ops_refused;
    int             ops_done;
    int             either_reads;
    int             meetings[string];

    string          errors            [          $];

    function new();
      edge_number = 0;
      foreach (results[i]) results[i] = 0;
      commits_armed     = 0;
      commits_late      = 0;
      commits_refused   = 0;
      commits_immediate = 0;
      commits_early     = 0;
      commits_done      = 0;
      lookups_exempt    = 0;
      map_swaps         = 0;
      slope_swaps       = 0;
      ops_refused       = 0;
      ops_done          = 0;
      either_reads      = 0;
      copy_cycles_max   = 0;
      reset();
    endfunction

    function void error(string text);
      errors.push_back($sformatf("edge %0d: %s", edge_number, text));
    endfunction

    function void meet(string name);
      if (meetings.exists(name)) meetings[name]++;
      else meetings[name] = 1;
    endfunction

    // State after the first edge with reset released
    function void reset();
      foreach (map_table[c, i]) map_table[c][i] = '0;
      foreach (gain_table[c, i]) gain_table[c][i] = '0;
      foreach (slope_table[c, i]) slope_table[c][i] = '0;
      foreach (map_dirty[i]) map_dirty[i] = 0;
      foreach (gain_dirty[i]) gain_dirty[i] = 0;
      foreach (slope_dirty[i]) slope_dirty[i] = 0;
      expect_cached[0] = 0;
      expect_cached[1] = 0;
      expect_stale[0]  = 0;
      expect_stale[1]  = 0;
      map_active       = 0;
      slope_active     = 0;
      map_pending      = 0;
      slope_pending    = 0;
      busy             = 0;
      early            = 0;
      arm_pulse        = 0;
      epoch            = '0;
      highest_valid    = 0;
      highest          = '0;
      boundary         = '0;
      flight[0]        = 0;
      flight[1]        = 0;
      takeback         = 0;
      held             = 0;
      cleared          = 0;
      reset_edge       = edge_number;
      map_swap_edge    = -1;
      slope_swap_edge  = -1;
      last_swap_edge   = -100;
      dirty_at_swap    = 0;
      reported_copy    = 0;
      lookup_queue.delete();
      gain_queue.delete();
      slope_queue.delete();
    endfunction

    function int expect_of(bit copy);
      if (expect_stale[copy]) begin
        expect_cached[copy] = 0;
        for (int i = 0; i < MAP_ENTRIES; i++) expect_cached[copy] += map_table[copy][i].valid;
        expect_stale[copy] = 0;
      end
      return expect_cached[copy];
    endfunction

    function int dirty_count(bit map_side);
      int count = 0;
      if (map_side) begin
        foreach (map_dirty[i]) count += map_dirty[i];
        foreach (gain_dirty[i]) count += gain_dirty[i];
      end else begin
        foreach (slope_dirty[i]) count += slope_dirty[i];
      end
      return count;
    endfunction

    function bit map_copying();
      return busy && !map_pending;
    endfunction

    function bit slope_copying();
      return busy && !slope_pending;
    endfunction

    function int copy_bound();
      return COPY_BASE + COPY_PER_ENTRY * dirty_at_swap;
    endfunction

    function bit entry_usable(map_entry_t entry, int channels_log2);
      int packet_channels = 1 << channels_log2;
      return entry.valid && (int'(entry.base) % packet_channels == 0)
          && (int'(entry.base) + packet_channels <= CHANNELS);
    endfunction

    // -------------------------------------------------------------------------
    // One rising edge
    // -------------------------------------------------------------------------
    function void step(input edge_in_t in);
      bit             map_active_before;
      bit             slope_active_before;
      bit             map_pending_before;
      bit             slope_pending_before;
      bit             busy_before;
      bit             cleared_before;
      bit             seq_error;
      bit             read;
      bit             exempt;
      bit             counted;
      bit             copy;
      bit             restart;
      bit             take;
      bit             take_rebase;
      bit             take_commit;
      seq_t           take_seq;
      bit             arm;
      bit             immediate;
      bit             late;
      bit             refused;
      bit             map_due;
      bit             slope_due;
      bit             map_early;
      bit             slope_early;
      lookup_expect_t lookup_item;
      gain_expect_t   gain_item;
      slope_expect_t  slope_item;
      map_entry_t     entry;
      longint         distance;

      edge_number++;
      map_active_before    = map_active;
      slope_active_before  = slope_active;
      map_pending_before   = map_pending;
      slope_pending_before = slope_pending;
      busy_before          = busy;
      cleared_before       = cleared;

      // Reads of the bins and the sweep, from the tables before the edge
      if (in.gain_read) begin
        copy             = map_active_before ^ in.gain_shadow;
        gain_item.due    = edge_number + 1;
        gain_item.entry  = gain_table[copy][in.gain_channel];
        gain_item.either = 0;
        gain_item.other  = gain_item.entry;
        if (!cleared_before) gain_item.entry = '0;
        if (map_copying() && copy != map_active_before && gain_dirty[in.gain_channel]) begin
          gain_item.either = 1;
          gain_item.other  = gain_table[!copy][in.gain_channel];
          meet("gain read of an entry the copy-back is writing");
        end
        gain_queue.push_back(gain_item);
      end
      if (in.slope_read) begin
        copy           = slope_active_before ^ in.slope_shadow;
        slope_item.due = edge_number + 1;
        for (int b = 0; b < BANKS; b++) begin
          int channel = in.slope_group * BANKS + b;
          slope_item.slopes[b] = cleared_before ? slope_table[copy][channel] : '0;
          slope_item.other[b] = slope_table[!copy][channel];
          slope_item.either[b] = slope_copying() && copy != slope_active_before
              && slope_dirty[channel];
        end
        slope_queue.push_back(slope_item);
      end

      // Lookup against H, then the copy and the entry. A lookup before the
      // boundary after bin B - 1 has closed is not counted in flight.
      read    = 0;
      counted = 0;
      copy    = map_active_before;
      if (in.lookup) begin
        distance = highest_valid ? serial(in.lookup_seq, highest) : 0;
        seq_error = highest_valid && (distance > in.jump || distance < -BACK_LIMIT);
        lookup_item.due = edge_number + LOOKUP_LATENCY - 1;
        lookup_item.base = '0;
        lookup_item.seq = in.lookup_seq;
        if (map_pending_before && serial(in.lookup_seq, boundary) >= 0) copy = !map_active_before;
        lookup_item.copy = copy;
        lookup_item.counted = 0;
        exempt = map_pending_before && in.running && serial(in.newest, boundary - 1) >= 0 &&
            serial(in.lookup_seq, boundary) < 0;
        if (seq_error) begin
          lookup_item.result = LOOKUP_SEQ_ERROR;
        end else if (!cleared_before) begin
          lookup_item.result = LOOKUP_UNMAPPED;
        end else begin
          read = 1;
          counted = !exempt;
          if (exempt) lookups_exempt++;
          entry = map_table[copy][in.lookup_index];
          lookup_item.base = entry.base;
          if (entry_usable(entry, in.channels_log2)) begin
            lookup_item.result  = LOOKUP_ACCEPTED;
            lookup_item.counted = counted;
          end else begin
            lookup_item.result = LOOKUP_UNMAPPED;
          end
        end
        results[lookup_item.result]++;
        lookup_queue.push_back(lookup_item);
        if (!seq_error && (!highest_valid || distance > 0)) begin
          highest       = in.lookup_seq;
          highest_valid = 1;
        end
      end

      // In-flight counts after this edge: the lookup, the take-back of an
      // unmapped lookup of the edge before, and both releases
      if (takeback) flight[takeback_copy]--;
      takeback = 0;
      if (counted) begin
        flight[copy]++;
        if (lookup_item.result == LOOKUP_UNMAPPED) begin
          takeback      = 1;
          takeback_copy = copy;
        end
      end
      if (in.ingress_release) begin
        if (flight[in.ingress_release_copy] == 0) error("ingress release with nothing in flight");
        else flight[in.ingress_release_copy]--;
      end
      if (in.bins_release) begin
        if (flight[in.bins_release_copy] == 0) error("bins release with nothing in flight");
        else flight[in.bins_release_copy]--;
      end
      if (in.lookup && (in.ingress_release || in.bins_release)) meet("lookup and a release");
      if (read && exempt && lookup_item.result == LOOKUP_ACCEPTED) begin
        meet("lookup not counted while the map swap waits");
      end
      if (in.ingress_release && in.bins_release) meet("two releases");

      // Command, held until the clear has finished
      take        = cleared_before && (in.command || held);
      take_rebase = held ? held_rebase : in.command_rebase;
      take_commit = held ? held_commit : in.command_commit;
      take_seq    = held ? held_seq : in.command_seq;
      if (take) begin
        held = 0;
      end else if (in.command) begin
        held        = 1;
        held_rebase = in.command_rebase;
        held_commit = in.command_commit;
        held_seq    = in.command_seq;
      end
      if (in.command_done_seen != take) begin
        error($sformatf("command done %0d, expected %0d", in.command_done_seen, take));
      end

      // A restart comes after the lookup of its edge
      restart = in.restart || (take && take_rebase);
      if (restart) begin
        highest_valid = 0;
        highest       = '0;
      end

      // Commit arm, after the lookup and the restart
      refused   = take && take_commit && busy_before;
      arm       = take && take_commit && !busy_before;
      immediate = arm && !highest_valid;
      late      = arm && highest_valid && serial(take_seq, highest) <= 0;
      if (in.refused_seen != refused)
        error($sformatf("refused %0d, expected %0d", in.refused_seen, refused));
      if (in.late_seen != late) error($sformatf("late %0d, expected %0d", in.late_seen, late));
      if (refused) commits_refused++;
      if (arm && in.lookup) meet("commit arm and lookup");
      if (arm && restart) meet("commit arm and restart");

      // Swaps, decided on the state before the edge
      map_due = map_pending_before && in.running && serial(in.newest, boundary - 1) >= 0 &&
          flight[map_active_before] == 0;
      slope_due = slope_pending_before && in.running && serial(in.next_output, boundary) >= 0;
      map_early = restart && map_pending_before && !map_due;
      slope_early = restart && slope_pending_before && !slope_due;
      if (restart && (map_due || slope_due)) meet("restart on the edge of a swap");
      if (restart && map_due && slope_pending_before && !slope_due) begin
        meet("restart on the map swap, slope swap taken early");
      end
      if (restart && slope_due && map_pending_before && !map_due) begin
        meet("restart on the slope swap, map swap taken early");
      end

      arm_pulse = arm;
      if (arm) begin
        commits_armed++;
        boundary = late ? highest + 1 : take_seq;
        busy     = 1;
        early    = 0;
        if (late) commits_late++;
        if (immediate) begin
          commits_immediate++;
        end else begin
          map_pending   = 1;
          slope_pending = 1;
        end
      end
      if (map_due || map_early || immediate) swap_map();
      if (slope_due || slope_early || immediate) swap_slopes();
      if (map_early || slope_early) begin
        early = 1;
        commits_early++;
      end

      // Events of the cycle before the edge
      if (in.events_seen.late_commit != late) error("late commit event");
      if (in.events_seen.refused != refused) error("refused event");
      if (in.events_seen.early_commit != (map_early || slope_early)) begin
        error($sformatf(
              "early commit event %0d, expected %0d",
              in.events_seen.early_commit,
              map_early || slope_early
              ));
      end
      if (in.events_seen.packet_in || in.events_seen.taken || in.events_seen.malformed ||
          in.events_seen.unmapped || in.events_seen.seq_error || in.events_seen.late ||
          in.events_seen.duplicate || in.events_seen.fill || in.events_seen.disabled ||
          in.events_seen.missing != 0 || in.events_seen.saturated != 0 ||
          in.events_seen.clamped != 0 || in.events_seen.skipped != 0 || in.events_seen.record ||
          in.events_seen.record_drop || in.events_seen.discarded_bins != 0 ||
          in.events_seen.discarded_outputs != 0) begin
        error("an event field of another unit is set");
      end

      // End of the copy-back, at the edge the unit shows it
      finish(in.events_seen.commit_done, busy_before, map_pending_before, slope_pending_before);

      // Table operation completed at this edge
      if (in.op_done) apply_op(in, busy_before, map_active_before, slope_active_before);

      // Clear after reset
      if (!cleared && edge_number - reset_edge >= CLEAR_CYCLES) cleared = 1;
    endfunction

    function void swap_map();
      map_active     = !map_active;
      map_pending    = 0;
      map_swap_edge  = edge_number;
      last_swap_edge = edge_number;
      map_swaps++;
      dirty_at_swap = dirty_count(1) + dirty_count(0);
      reported_copy = 0;
    endfunction

    function void swap_slopes();
      slope_active    = !slope_active;
      slope_pending   = 0;
      slope_swap_edge = edge_number;
      last_swap_edge  = edge_number;
      epoch           = epoch + 1'b1;
      slope_swaps++;
      dirty_at_swap = dirty_count(1) + dirty_count(0);
      reported_copy = 0;
    endfunction

    // The copy-back has no fixed length, only its bound after the later swap
    function void finish(bit done_seen, bit busy_before, bit map_pending_before,
                         bit slope_pending_before);
      longint later;
      later = (map_swap_edge > slope_swap_edge) ? map_swap_edge : slope_swap_edge;
      if (done_seen) begin
        if (!busy_before || map_pending_before || slope_pending_before) begin
          error("commit done before both swaps");
          return;
        end
        if (edge_number - later > copy_bound()) begin
          error($sformatf(
                "copy-back of %0d entries took %0d cycles, bound %0d",
                dirty_at_swap,
                edge_number - later,
                copy_bound()
                ));
        end
        if (edge_number - later > copy_cycles_max) copy_cycles_max = int'(edge_number - later);
        foreach (map_dirty[i]) begin
          if (map_dirty[i]) map_table[!map_active][i] = map_table[map_active][i];
          map_dirty[i] = 0;
        end
        foreach (gain_dirty[i]) begin
          if (gain_dirty[i]) gain_table[!map_active][i] = gain_table[map_active][i];
          gain_dirty[i] = 0;
        end
        foreach (slope_dirty[i]) begin
          if (slope_dirty[i]) slope_table[!slope_active][i] = slope_table[slope_active][i];
          slope_dirty[i] = 0;
        end
        expect_stale[!map_active] = 1;
        busy = 0;
        commits_done++;
      end else if (busy && !map_pending && !slope_pending && !reported_copy &&
                   edge_number - later > copy_bound()) begin
        error($sformatf(
              "copy-back of %0d entries not done in %0d cycles", dirty_at_swap, copy_bound()));
        reported_copy = 1;
      end
    endfunction

    function void apply_op(edge_in_t in, bit busy_before, bit map_active_before,
                           bit slope_active_before);
      bit          refuse;
      bit          active_copy;
      bit          copy;
      logic [31:0] expected;
      logic [31:0] other;

      ops_done++;
      if (!cleared) error("table operation done before the clear finished");
      refuse = ((in.op == TABLE_OP_WRITE || in.op == TABLE_OP_READ_SHADOW) &&
                (busy_before || in.table_id == TABLE_MEAN)) ||
               (in.table_id != TABLE_MAP && in.op_index >= CHANNELS);
      if (in.op_error_seen != refuse) begin
        error($sformatf(
              "%s of %s %0d: error %0d, expected %0d",
              in.op.name(),
              in.table_id.name(),
              in.op_index,
              in.op_error_seen,
              refuse
              ));
      end
      if (refuse) begin
        ops_refused++;
        return;
      end
      active_copy = (in.table_id == TABLE_SLOPE) ? slope_active_before : map_active_before;
      copy = (in.op == TABLE_OP_READ_ACTIVE) ? active_copy : !active_copy;
      case (in.op)
        TABLE_OP_WRITE: begin
          case (in.table_id)
            TABLE_MAP: begin
              map_table[copy][in.op_index] = '{valid: in.op_data[31], base: in.op_data[7:0]};
              map_dirty[in.op_index]       = 1;
              expect_stale[copy]           = 1;
            end
            TABLE_GAIN: begin
              gain_table[copy][in.op_index] = in.op_data[16:0];
              gain_dirty[in.op_index]       = 1;
            end
            default: begin
              slope_table[copy][in.op_index] = in.op_data[15:0];
              slope_dirty[in.op_index]       = 1;
            end
          endcase
        end
        TABLE_OP_READ_ACTIVE, TABLE_OP_READ_SHADOW: begin
          expected = read_word(in.table_id, copy, in.op_index);
          other    = read_word(in.table_id, !copy, in.op_index);
          // A read of the active copy may have started before a swap
          if (in.read_data_seen !== expected &&
              !(in.op == TABLE_OP_READ_ACTIVE && edge_number - last_swap_edge <= SWAP_TOLERANCE &&
                in.read_data_seen === other)) begin
            error($sformatf(
                  "%s of %s %0d: %h, expected %h",
                  in.op.name(),
                  in.table_id.name(),
                  in.op_index,
                  in.read_data_seen,
                  expected
                  ));
          end
        end
        default: begin
          if (in.read_data_seen !== '0) error("operation none with read data");
        end
      endcase
    endfunction

    function logic [31:0] read_word(table_id_e table_id, bit copy, int index);
      logic [31:0] word = '0;
      case (table_id)
        TABLE_MAP: begin
          word[7:0] = map_table[copy][index].base;
          word[31]  = map_table[copy][index].valid;
        end
        TABLE_GAIN:  word[16:0] = gain_table[copy][index];
        TABLE_SLOPE: word[15:0] = slope_table[copy][index];
        default:     word = '0;
      endcase
      return word;
    endfunction

  endclass

endpackage
