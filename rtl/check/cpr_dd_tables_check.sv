// =============================================================================
// cpr_dd_tables_check.sv : assertions bound to cpr_dd_tables
// =============================================================================

module cpr_dd_tables_check
  import cpr_dd_pkg::*;
#(
    parameter int FLIGHT_BITS = 8
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             req_valid,
    input seq_t                             req_seq,
    input logic                             rsp_valid,
    input lookup_result_e                   rsp_result,
    input logic                             rsp_counted,
    input logic                             lookup_seq_error,
    input logic                             lookup_read,
    input logic                             lookup_counted,
    input logic                             lookup_copy,
    input logic                             takeback_valid,
    input logic                             takeback_copy,
    input logic                             ingress_release_valid,
    input logic                             ingress_release_copy,
    input logic                             bins_release_valid,
    input logic                             bins_release_copy,
    input logic           [FLIGHT_BITS-1:0] flight               [2],
    input logic           [FLIGHT_BITS-1:0] flight_next          [2],
    input logic                             restart,
    input logic                             arm,
    input logic                             commit_arm,
    input logic                             immediate,
    input logic                             map_swap,
    input logic                             slope_swap,
    input logic                             map_active,
    input logic                             slope_active,
    input logic                             map_pending,
    input logic                             slope_pending,
    input logic                             busy,
    input logic                             cleared,
    input logic                             highest_valid,
    input seq_t                             highest,
    input seq_t                             boundary,
    input epoch_t                           epoch,
    input logic                             running,
    input seq_t                             newest,
    input seq_t                             next_output,
    input logic                             copy_idle,
    input logic                             command_valid,
    input logic                             command_held,
    input logic                             command_done,
    input logic                             command_refused,
    input logic                             command_late,
    input logic                             commit_done,
    input logic                             early_commit,
    input logic                             op_valid,
    input logic                             op_idle,
    input logic                             op_done,
    input logic                             op_error,
    input logic                             table_write,
    input logic                             map_copy_read,
    input logic                             map_copy_write,
    input logic                             gain_copy_read,
    input logic                             gain_copy_write,
    input logic                             slope_copy_write,
    input logic                             gain_read,
    input logic                             gain_read_copy,
    input expect_t                          expect_count         [2]
);

  localparam int CLEAR_CYCLES = MAP_ENTRIES;

  // Cycles since reset, so that $past never looks across a reset
  int unsigned cycles_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < LOOKUP_LATENCY) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Latency and the clear after reset
  // ---------------------------------------------------------------------------
  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> ##LOOKUP_LATENCY rsp_valid);

  a_lookup_response_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> cycles_since_reset >= LOOKUP_LATENCY && $past(
      req_valid, LOOKUP_LATENCY
  ));

  a_clear_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rst_n
  ) |-> !cleared [* CLEAR_CYCLES] ##1 cleared);

  a_cleared_stays :
  assert property (@(posedge clk) disable iff (!rst_n) cleared |=> cleared);

  a_unmapped_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !cleared |-> ##LOOKUP_LATENCY rsp_result != LOOKUP_ACCEPTED);

  a_nothing_counted_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) !cleared |-> !lookup_read && !lookup_counted);

  // ---------------------------------------------------------------------------
  // Highest sequence
  // ---------------------------------------------------------------------------
  a_highest_moves_at_lookup_or_restart :
  assert property (@(posedge clk) disable iff (!rst_n) !req_valid && !restart |=> $stable(
      highest
  ) && $stable(
      highest_valid
  ));

  a_sequence_error_keeps_highest :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_seq_error && !restart |=> $stable(
      highest
  ) && $stable(
      highest_valid
  ));

  a_sequence_error_needs_highest :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_seq_error |-> highest_valid);

  a_restart_unsets_highest :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> !highest_valid);

  a_highest_only_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      highest_valid && !restart |=> !highest_valid || (seq_diff(
      highest, $past(highest)
  ) >= 0));

  // ---------------------------------------------------------------------------
  // Packets in flight
  // ---------------------------------------------------------------------------
  // A lookup before the boundary is not counted once bin B - 1 has closed
  // while the map swap is pending
  logic exempt;

  assign exempt = map_pending && running && (seq_diff(
      newest, boundary - 1'b1
  ) >= 0) && (seq_diff(
      req_seq, boundary
  ) < 0);

  a_read_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_read == (req_valid && !lookup_seq_error && cleared));

  a_counted_rule :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_counted == (lookup_read && !exempt));

  a_exempt_on_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_read && exempt |-> lookup_copy == map_active);

  a_response_counted_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_counted |-> rsp_result == LOOKUP_ACCEPTED);

  a_response_counted_as_looked_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_result == LOOKUP_ACCEPTED && cycles_since_reset >= LOOKUP_LATENCY
      |-> rsp_counted == $past(
      lookup_counted, LOOKUP_LATENCY
  ));

  for (genvar copy = 0; copy < 2; copy++) begin : g_flight
    logic [FLIGHT_BITS+1:0] gain;
    logic [FLIGHT_BITS+1:0] loss;

    assign gain = {2'b00, flight[copy]} + (FLIGHT_BITS + 2)'(lookup_counted && (lookup_copy == 1'(copy)));
    assign loss = (FLIGHT_BITS + 2)'(takeback_valid && (takeback_copy == 1'(copy)))
                + (FLIGHT_BITS + 2)'(ingress_release_valid && (ingress_release_copy == 1'(copy)))
                + (FLIGHT_BITS + 2)'(bins_release_valid && (bins_release_copy == 1'(copy)));

    a_flight_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) gain >= loss);

    a_flight_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        gain - loss < (FLIGHT_BITS + 2)'(1 << FLIGHT_BITS));
  end

  // ---------------------------------------------------------------------------
  // Commit arm and swaps
  // ---------------------------------------------------------------------------
  a_pending_only_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (map_pending || slope_pending) |-> busy);

  a_arm_only_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) arm |-> !busy && !command_refused);

  a_arm_starts_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm && !immediate |=> busy && map_pending && slope_pending);

  a_immediate_swaps_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      immediate |-> map_swap && slope_swap ##1 busy && !map_pending && !slope_pending);

  a_map_swap_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) map_swap |-> map_pending || immediate);

  a_slope_swap_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) slope_swap |-> slope_pending || immediate);

  a_map_swap_conditions :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_swap && !restart && !immediate
      |-> running && (seq_diff(
      newest, boundary - 1'b1
  ) >= 0) && (flight_next[map_active] == '0));

  a_map_swap_taken :
  assert property (@(posedge clk) disable iff (!rst_n) map_pending && running && (seq_diff(
      newest, boundary - 1'b1
  ) >= 0) && (flight_next[map_active] == '0) |-> map_swap);

  a_slope_swap_conditions :
  assert property (@(posedge clk) disable iff (!rst_n)
      slope_swap && !restart && !immediate |-> running && (seq_diff(
      next_output, boundary
  ) >= 0));

  a_slope_swap_taken :
  assert property (@(posedge clk) disable iff (!rst_n) slope_pending && running && (seq_diff(
      next_output, boundary
  ) >= 0) |-> slope_swap);

  a_restart_takes_pending_swaps :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart |-> (!map_pending || map_swap) && (!slope_pending || slope_swap));

  a_early_only_at_restart :
  assert property (@(posedge clk) disable iff (!rst_n) early_commit |-> restart);

  a_map_active_only_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) !map_swap |=> $stable(map_active));

  a_map_active_flips_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) map_swap |=> map_active != $past(
      map_active
  ));

  a_epoch_steps_at_slope_swap :
  assert property (@(posedge clk) disable iff (!rst_n) slope_swap |=> (epoch == $past(
      epoch
  ) + 1'b1) && (slope_active != $past(
      slope_active
  )));

  a_epoch_only_at_slope_swap :
  assert property (@(posedge clk) disable iff (!rst_n) !slope_swap |=> $stable(
      epoch
  ) && $stable(
      slope_active
  ));

  a_arm_pulse_follows_arm :
  assert property (@(posedge clk) disable iff (!rst_n) arm |=> commit_arm);

  a_arm_pulse_only_after_arm :
  assert property (@(posedge clk) disable iff (!rst_n) !arm |=> !commit_arm);

  a_boundary_only_at_arm :
  assert property (@(posedge clk) disable iff (!rst_n) !arm |=> $stable(boundary));

  // ---------------------------------------------------------------------------
  // Copy-back and commit done
  // ---------------------------------------------------------------------------
  a_map_copy_after_map_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_copy_read || map_copy_write || gain_copy_read || gain_copy_write
      |-> busy && !map_pending);

  a_slope_copy_after_slope_swap :
  assert property (@(posedge clk) disable iff (!rst_n) slope_copy_write |-> busy && !slope_pending);

  a_copy_lookups_read_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && !map_pending && lookup_read |-> lookup_copy == map_active);

  a_copy_write_yields_to_gain_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_copy_write |-> !(gain_read && cleared && (gain_read_copy != map_active)));

  a_done_conditions :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_done |-> busy && !map_pending && !slope_pending && copy_idle);

  a_done_ends_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |=> !busy);

  a_busy_ends_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !commit_done && !arm |=> busy);

  for (genvar copy = 0; copy < 2; copy++) begin : g_expect
    a_expect_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        expect_count[copy] <= EXPECT_BITS'(MAP_ENTRIES));
  end

  // ---------------------------------------------------------------------------
  // Commands and table operations
  // ---------------------------------------------------------------------------
  a_command_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) command_valid |-> !command_held);

  a_command_answers_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (command_refused || command_late) |-> command_done);

  a_command_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(command_refused && command_late));

  a_command_waits_for_clear :
  assert property (@(posedge clk) disable iff (!rst_n) command_done |-> cleared);

  a_op_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> op_idle);

  a_op_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |=> !op_done);

  a_op_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) op_error |-> op_done);

  a_op_waits_for_clear :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |-> cleared);

  a_no_table_write_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> !busy);

endmodule
