// =============================================================================
// tb_fdw_tables_model_pkg.sv : reference model of the tables and commits
// =============================================================================

package tb_fdw_tables_model_pkg;
  import cpr_fdw_pkg::*;

  localparam int CLEAR_CYCLES = MAP_ENTRIES;
  localparam int IDLE_MAX = (1 << IDLE_BITS) - 1;

  typedef enum int {
    COMMIT_IDLE,
    COMMIT_ARMED,
    COMMIT_RETIRING,
    COMMIT_COPYING
  } commit_state_e;

  // ---------------------------------------------------------------------------
  // Inputs of one rising edge and the answers expected at it
  // ---------------------------------------------------------------------------
  // Every field describes the cycle that ends at the edge. The swap, the end
  // of the copy-back and the end of the clear are read from the unit's outputs
  // and checked against their rules here, because the specification bounds
  // the end of the copy-back without fixing its edge.
  typedef struct packed {
    bit           lookup;
    map_index_t   lookup_index;
    seq_t         lookup_seq;
    bit           read;
    logic         read_copy;
    antenna_t     read_antenna;
    bit           done;
    logic         done_copy;
    bit           command;
    bit           rebase;
    seq_t         command_seq;
    bit access;
    table_op_e    access_op;
    bit           access_model;
    int           access_index;
    map_entry_t   write_map;
    model_entry_t write_model;
    bit           swap_seen;
    bit           busy_fall_seen;
    bit           done_pulse_seen;
    bit           cleared_seen;
  } edge_in_t;

  typedef struct packed {
    bit             lookup;
    lookup_result_e result;
    logic           copy;
    epoch_t         epoch;
    antenna_t       first_antenna;
    frequency_t     frequency;
    model_entry_t   read_entry;
    bit             command_refused;
    bit             command_late;
    bit             access_refused;
    map_entry_t     read_map;
    model_entry_t   read_model;
    bit             read_alternative;
    map_entry_t     read_map_alternative;
    model_entry_t   read_model_alternative;
    bit             retired;
    bit             swapped;
    bit             finished;
  } edge_out_t;

  function automatic longint signed serial(input seq_t a, input seq_t b);
    return longint'(seq_diff(a, b));
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  class tables_model;
    // Registers of the control unit
    int            lag;
    longint        jump;
    int            idle_limit;
    int            antennas;
    int            payload;

    // Tables and written entries
    map_entry_t    map_copy              [          2] [MAP_ENTRIES];
    model_entry_t  model_copy            [          2] [   ANTENNAS];
    bit            map_dirty             [MAP_ENTRIES];
    bit            model_dirty           [   ANTENNAS];

    // Commit state
    commit_state_e state;
    logic          active;
    epoch_t        epoch;
    bit            highest_valid;
    seq_t          highest;
    bit            retired_valid;
    seq_t          retired;
    seq_t          boundary;
    int            flight                [          2];
    int            idle_count;
    bit            cleared;
    bit            takeback;
    logic          takeback_copy;

    // Edges and bounds
    longint        edge_number;
    longint        reset_edge;
    longint        retire_edge;
    longint        swap_ready_edge;
    longint        swap_edge;
    longint        done_pulse_edge;
    longint        busy_fall_edge;
    longint        last_swap_edge;
    int            swap_slack;
    int            copy_map_entries;
    int            copy_model_entries;
    int            copy_lookups;
    int            copy_cycles_max;
    int            swap_wait_max;
    int            clear_slack;
    longint        clear_seen;
    int            busy_lag              [          2];
    bit            reported_swap;
    bit            reported_copy;
    bit            reported_clear;

    // Counts for the closing summary
    int            commits_done;
    int            retire_lookup;
    int            retire_idle;
    int            rebase_replaced;
    int            idle_met_lookup;
    int            idle_met_seq_error;
    int            rebase_met_retirement;
    int            boundary_forgotten;
    int            results               [          4];

    string         errors                [          $];

    function new();
      lag         = 16;
      jump        = 1024;
      idle_limit  = 65536;
      antennas    = 1;
      payload     = 8;
      swap_slack  = 0;
      clear_slack = 0;
      foreach (results[i]) results[i] = 0;
      commits_done          = 0;
      retire_lookup         = 0;
      retire_idle           = 0;
      rebase_replaced       = 0;
      idle_met_lookup       = 0;
      idle_met_seq_error    = 0;
      rebase_met_retirement = 0;
      boundary_forgotten    = 0;
      copy_cycles_max       = 0;
      clear_seen            = -1;
      busy_lag[0]           = 0;
      busy_lag[1]           = 0;
      swap_wait_max         = 0;
      edge_number           = 0;
      last_swap_edge        = -100;
      reset();
    endfunction

    function void error(string text);
      errors.push_back(text);
    endfunction

    // State at the first edge with reset released
    function void reset();
      foreach (map_copy[c, i]) map_copy[c][i] = '0;
      foreach (model_copy[c, i]) model_copy[c][i] = '0;
      foreach (map_dirty[i]) map_dirty[i] = 1'b0;
      foreach (model_dirty[i]) model_dirty[i] = 1'b0;
      state           = COMMIT_IDLE;
      active          = 1'b0;
      epoch           = '0;
      highest_valid   = 1'b0;
      highest         = '0;
      retired_valid   = 1'b0;
      retired         = '0;
      boundary        = '0;
      flight[0]       = 0;
      flight[1]       = 0;
      idle_count      = 0;
      cleared         = 1'b0;
      takeback        = 1'b0;
      takeback_copy   = 1'b0;
      reset_edge      = edge_number;
      swap_ready_edge = -1;
      swap_edge       = -1;
      done_pulse_edge = -1;
      busy_fall_edge  = -1;
      reported_swap   = 0;
      reported_copy   = 0;
      reported_clear  = 0;
    endfunction

    function bit busy();
      return state != COMMIT_IDLE;
    endfunction

    function bit armed();
      return state == COMMIT_ARMED;
    endfunction

    function int dirty_map_count();
      int count = 0;
      foreach (map_dirty[i]) count += map_dirty[i];
      return count;
    endfunction

    function int dirty_model_count();
      int count = 0;
      foreach (model_dirty[i]) count += model_dirty[i];
      return count;
    endfunction

    function int copy_bound();
      return 16 + 2 * copy_map_entries + (payload + 1) * copy_model_entries + copy_lookups;
    endfunction

    // -------------------------------------------------------------------------
    // One rising edge
    // -------------------------------------------------------------------------
    function void step(input edge_in_t in, output edge_out_t out);
      commit_state_e state_before;
      logic          active_before;
      bit            highest_valid_before;
      seq_t          highest_before;
      seq_t          boundary_before;
      bit            busy_before;
      bit            takeback_now;
      logic          takeback_now_copy;
      bit            counted;
      bit            restart;
      bit            held;
      int            active_flight;
      bit            retire;
      bit            accepted;
      map_entry_t    entry;

      edge_number++;
      out                  = '0;
      state_before         = state;
      active_before        = active;
      highest_valid_before = highest_valid;
      highest_before       = highest;
      boundary_before      = boundary;
      busy_before          = busy();

      // Unmapped lookup of the edge before leaves the in-flight count
      takeback_now         = takeback;
      takeback_now_copy    = takeback_copy;
      takeback             = 1'b0;
      if (takeback_now) flight[takeback_now_copy]--;

      // Model read, from the copy as it stands before the edge
      if (in.read) out.read_entry = model_copy[in.read_copy][in.read_antenna];

      // Lookup
      counted = 0;
      if (in.lookup) begin
        out.lookup = 1;
        out.copy   = active;
        out.epoch  = epoch;
        if (highest_valid && serial(in.lookup_seq, highest) > jump) begin
          out.result = LOOKUP_SEQ_ERROR;
        end else if (highest_valid && serial(in.lookup_seq, highest) < -BACK_LIMIT) begin
          out.result = LOOKUP_SEQ_ERROR;
        end else if (retired_valid && serial(in.lookup_seq, retired) < 0) begin
          out.result = LOOKUP_STALE;
        end else begin
          if ((state == COMMIT_ARMED || state == COMMIT_RETIRING) && serial(
                  in.lookup_seq, boundary
              ) >= 0) begin
            out.copy  = !active;
            out.epoch = epoch + 1'b1;
          end
          counted = 1;
          flight[out.copy]++;
          entry = map_copy[out.copy][in.lookup_index];
          if (!cleared || !entry.valid || int'(entry.first_antenna) + antennas > ANTENNAS) begin
            out.result    = LOOKUP_UNMAPPED;
            takeback      = 1'b1;
            takeback_copy = out.copy;
          end else begin
            out.result        = LOOKUP_ACCEPTED;
            out.first_antenna = entry.first_antenna;
            out.frequency     = entry.frequency;
          end
        end
        results[out.result]++;
        if (out.result != LOOKUP_SEQ_ERROR) begin
          if (!highest_valid || serial(in.lookup_seq, highest) > 0) highest = in.lookup_seq;
          highest_valid = 1'b1;
        end
      end

      // Last model read of a packet
      if (in.done) begin
        if (flight[in.done_copy] == 0) begin
          error($sformatf("model done of copy %0d with no packet in flight", in.done_copy));
        end else begin
          flight[in.done_copy]--;
        end
      end

      // Idle count
      restart = in.lookup && out.result != LOOKUP_SEQ_ERROR;
      active_flight = flight_before_edge(active_before, counted, out.copy, in.done, in.done_copy,
                                         takeback_now, takeback_now_copy);
      held = active_flight > 0;
      retire = 0;
      if (state_before == COMMIT_ARMED) begin
        if (in.lookup && out.result != LOOKUP_SEQ_ERROR && serial(
                in.lookup_seq, boundary_before
            ) >= lag) begin
          retire = 1;
          retire_lookup++;
        end else if (idle_limit != 0 && !restart && !held && idle_count >= idle_limit - 1 &&
                     highest_valid_before && serial(
                boundary_before, highest_before
            ) <= 1) begin
          retire = 1;
          retire_idle++;
          if (in.lookup) idle_met_seq_error++;
        end else if (idle_limit != 0 && restart && idle_count == idle_limit - 1 &&
                     highest_valid_before && serial(
                boundary_before, highest_before
            ) <= 1) begin
          idle_met_lookup++;
        end
      end
      if (restart || held) idle_count = 0;
      else if (idle_count < IDLE_MAX) idle_count++;

      // Back limit on the kept boundary
      if (retired_valid && serial(highest, retired) > BACK_LIMIT) begin
        retired_valid = 1'b0;
        boundary_forgotten++;
      end

      // Commit command, decided on the state before the edge
      accepted = 0;
      if (in.command) begin
        if (state_before == COMMIT_RETIRING || state_before == COMMIT_COPYING) begin
          out.command_refused = 1;
        end else if (state_before == COMMIT_ARMED && !in.rebase) begin
          out.command_refused = 1;
        end else if (!in.rebase && highest_valid_before && serial(
                in.command_seq, highest_before
            ) > jump) begin
          out.command_refused = 1;
        end else begin
          accepted = 1;
          if (in.rebase || !highest_valid) begin
            boundary      = in.command_seq;
            highest       = in.command_seq - 1;
            highest_valid = 1'b1;
            if (in.rebase) retired_valid = 1'b0;
          end else if (serial(in.command_seq, highest) > 0) begin
            boundary = in.command_seq;
          end else begin
            boundary         = highest + 1;
            out.command_late = 1;
          end
          if (state_before == COMMIT_ARMED) rebase_replaced++;
          if (retire) rebase_met_retirement++;
          state = COMMIT_ARMED;
        end
      end

      // Retirement, unless a re-base of this edge replaced the commit
      if (retire && !accepted) begin
        state         = COMMIT_RETIRING;
        retired       = boundary_before;
        retired_valid = 1'b1;
        retire_edge   = edge_number;
        out.retired   = 1;
      end

      // Swap, at the edge the unit shows it
      check_swap(in, state_before, active_before, counted, out.copy, takeback_now,
                 takeback_now_copy);

      // End of the copy-back, at the edge busy clears
      check_finish(in, state_before);
      if (state == COMMIT_COPYING && in.lookup) copy_lookups++;

      // Table access, refused on busy before the edge
      if (in.access) apply_access(in, busy_before, active_before, out);

      // Clear after reset
      if (in.cleared_seen) begin
        if (cleared) begin
          error("cleared rose twice");
        end else if (edge_number - reset_edge < CLEAR_CYCLES ||
                     edge_number - reset_edge > CLEAR_CYCLES + clear_slack) begin
          error($sformatf(
                "clear finished %0d edges after reset, expected %0d",
                edge_number - reset_edge,
                CLEAR_CYCLES
                ));
        end
        cleared    = 1'b1;
        clear_seen = edge_number - reset_edge;
      end else if (!cleared && !reported_clear &&
                   edge_number - reset_edge > CLEAR_CYCLES + clear_slack) begin
        error("clear not finished");
        reported_clear = 1;
      end

      out.swapped  = in.swap_seen;
      out.finished = in.busy_fall_seen;
    endfunction

    // Packets in flight in the active copy as the idle count sees them: the
    // count before the edge less an unmapped take-back of the same edge. A
    // packet counts up to and including the edge of its model done.
    function int flight_before_edge(logic active_copy, bit counted, logic counted_copy, bit done,
                                    logic done_copy, bit takeback_now, logic takeback_now_copy);
      int count;
      count = flight[active_copy];
      if (counted && counted_copy == active_copy) count--;
      if (done && done_copy == active_copy) count++;
      return count;
    endfunction

    function void check_swap(edge_in_t in, commit_state_e state_before, logic active_before,
                             bit counted, logic counted_copy, bit takeback_now,
                             logic takeback_now_copy);
      int pending;
      bit ready;

      // Packets of the active copy before the edge, less an unmapped take-back
      pending = flight[active_before];
      if (counted && counted_copy == active_before) pending--;
      if (in.done && in.done_copy == active_before) pending++;
      ready = state_before == COMMIT_RETIRING && pending == 0 &&
          !(counted && counted_copy == active_before);
      if (ready && swap_ready_edge < 0) swap_ready_edge = edge_number;

      if (in.swap_seen) begin
        if (state_before != COMMIT_RETIRING) begin
          error($sformatf("epoch changed in state %s", state_before.name()));
        end else if (flight[active_before] != 0 || (counted && counted_copy == active_before)) begin
          error($sformatf(
                "swap with %0d packets of epoch %0d in flight", flight[active_before], epoch));
        end else if (swap_ready_edge >= 0 && edge_number - swap_ready_edge > swap_slack) begin
          error($sformatf(
                "swap %0d edges after the last packet of the epoch", edge_number - swap_ready_edge
                ));
        end
        if (swap_ready_edge >= 0 && edge_number - swap_ready_edge > swap_wait_max) begin
          swap_wait_max = int'(edge_number - swap_ready_edge);
        end
        active             = !active;
        epoch              = epoch + 1'b1;
        state              = COMMIT_COPYING;
        swap_edge          = edge_number;
        last_swap_edge     = edge_number;
        swap_ready_edge    = -1;
        copy_map_entries   = dirty_map_count();
        copy_model_entries = dirty_model_count();
        copy_lookups       = 0;
        done_pulse_edge    = -1;
        busy_fall_edge     = -1;
        reported_copy      = 0;
      end else if (swap_ready_edge >= 0 && state == COMMIT_RETIRING && !reported_swap &&
                   edge_number - swap_ready_edge > swap_slack) begin
        error($sformatf(
              "no swap %0d edges after the last packet of epoch %0d",
              edge_number - swap_ready_edge,
              epoch
              ));
        reported_swap = 1;
      end
      if (state != COMMIT_RETIRING) swap_ready_edge = -1;
    endfunction

    // The copy-back ends with the done pulse, and busy clears at the edge of
    // the pulse or the edge after it.
    function void check_finish(edge_in_t in, commit_state_e state_before);
      if (in.done_pulse_seen) begin
        if (state_before != COMMIT_COPYING) begin
          error($sformatf("commit done in state %s", state_before.name()));
        end else if (done_pulse_edge >= 0) begin
          error("second commit done of one commit");
        end else begin
          done_pulse_edge = edge_number;
          if (edge_number - swap_edge > copy_bound()) begin
            error($sformatf(
                  "copy-back of %0d map and %0d model entries took %0d cycles, bound %0d",
                  copy_map_entries,
                  copy_model_entries,
                  edge_number - swap_edge,
                  copy_bound()
                  ));
          end
          if (edge_number - swap_edge > copy_cycles_max) begin
            copy_cycles_max = int'(edge_number - swap_edge);
          end
        end
      end
      if (state_before == COMMIT_COPYING && done_pulse_edge < 0 && !reported_copy &&
          edge_number - swap_edge > copy_bound()) begin
        error($sformatf(
              "copy-back of %0d map and %0d model entries not done after %0d cycles",
              copy_map_entries,
              copy_model_entries,
              copy_bound()
              ));
        reported_copy = 1;
      end

      if (in.busy_fall_seen) begin
        if (state_before != COMMIT_COPYING) begin
          error($sformatf("busy cleared in state %s", state_before.name()));
          return;
        end
        if (done_pulse_edge < 0) begin
          done_pulse_edge = edge_number;
          if (!in.done_pulse_seen) error("busy cleared before commit done");
        end else if (edge_number - done_pulse_edge > 1) begin
          error($sformatf("busy cleared %0d edges after commit done", edge_number - done_pulse_edge
                ));
        end else begin
          busy_lag[edge_number-done_pulse_edge]++;
        end
        foreach (map_dirty[i]) begin
          if (map_dirty[i]) map_copy[!active][i] = map_copy[active][i];
          map_dirty[i] = 1'b0;
        end
        foreach (model_dirty[i]) begin
          if (model_dirty[i]) model_copy[!active][i] = model_copy[active][i];
          model_dirty[i] = 1'b0;
        end
        state = COMMIT_IDLE;
        busy_fall_edge = edge_number;
        commits_done++;
      end else if (state_before == COMMIT_COPYING && done_pulse_edge >= 0 &&
                   edge_number - done_pulse_edge >= 1 && !reported_copy) begin
        error("busy still set an edge after commit done");
        reported_copy = 1;
      end
    endfunction

    function void apply_access(edge_in_t in, bit busy_before, logic active_before,
                               ref edge_out_t out);
      logic copy;

      if (!cleared) error("table access completed before the clear finished");
      if (in.access_op == TABLE_OP_NONE) return;
      if (in.access_model && in.access_index >= ANTENNAS) begin
        out.access_refused = 1;
        return;
      end
      if ((in.access_op == TABLE_OP_WRITE || in.access_op == TABLE_OP_READ_SHADOW) &&
          busy_before) begin
        out.access_refused = 1;
        return;
      end
      copy = (in.access_op == TABLE_OP_READ_ACTIVE) ? active_before : !active_before;
      case (in.access_op)
        TABLE_OP_WRITE: begin
          if (in.access_model) begin
            model_copy[copy][in.access_index] = in.write_model;
            model_dirty[in.access_index]      = 1'b1;
          end else begin
            map_copy[copy][in.access_index] = in.write_map;
            map_dirty[in.access_index]      = 1'b1;
          end
        end
        default: begin
          out.read_map   = map_copy[copy][in.access_index%MAP_ENTRIES];
          out.read_model = model_copy[copy][in.access_index%ANTENNAS];
          // A read of the active copy issued before a swap returns the copy
          // that was active then, whose entry the copy-back has not yet
          // changed in the model.
          if (in.access_op == TABLE_OP_READ_ACTIVE && edge_number - last_swap_edge <= 4) begin
            out.read_alternative       = 1;
            out.read_map_alternative   = map_copy[!copy][in.access_index%MAP_ENTRIES];
            out.read_model_alternative = model_copy[!copy][in.access_index%ANTENNAS];
          end
        end
      endcase
    endfunction

  endclass

endpackage
