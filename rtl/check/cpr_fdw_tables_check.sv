// =============================================================================
// cpr_fdw_tables_check.sv : assertions bound to cpr_fdw_tables
// =============================================================================

module cpr_fdw_tables_check
  import cpr_fdw_pkg::*;
#(
    parameter int FLIGHT_BITS = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                req_valid,
    input logic                                rsp_valid,
    input lookup_result_e                      rsp_result,
    input logic                                lookup_counted,
    input logic                                lookup_copy,
    input logic                                lookup_read,
    input logic                                model_read,
    input logic                                model_copy,
    input logic                                model_entry_valid,
    input logic                                unmapped_valid,
    input logic                                unmapped_copy,
    input logic                                done_valid,
    input logic                                done_copy,
    input logic           [   FLIGHT_BITS-1:0] flight           [2],
    input logic                                swap,
    input logic                                retire,
    input logic                                active,
    input epoch_t                              epoch,
    input logic                                busy,
    input logic                                armed,
    input logic                                copying,
    input logic                                cleared,
    input logic                                highest_valid,
    input seq_t                                highest,
    input seq_t                                boundary,
    input logic                                retired_valid,
    input logic                                lookup_seq_error,
    input logic                                retire_by_lookup,
    input logic           [     IDLE_BITS-1:0] idle,
    input logic           [     IDLE_BITS-1:0] idle_limit,
    input logic           [     JUMP_BITS-1:0] jump,
    input logic                                command_valid,
    input logic                                command_rebase,
    input seq_t                                command_seq,
    input logic                                rebase_arm,
    input logic                                command_refused,
    input logic                                command_late,
    input logic                                commit_done,
    input logic                                access_valid,
    input table_op_e                           access_op,
    input logic                                access_model,
    input logic           [MAP_INDEX_BITS-1:0] access_index,
    input logic                                access_done,
    input logic                                access_refused,
    input logic                                access_issue,
    input logic                                access_copy,
    input logic                                access_write,
    input logic           [               1:0] map_weight_use,
    input logic           [               1:0] model_weight_use,
    input logic           [               1:0] map_copy_use,
    input logic           [               1:0] model_copy_use,
    input logic                                map_copy_read,
    input logic                                map_copy_write,
    input logic                                model_copy_read,
    input logic                                model_copy_write
);

  localparam int CLEAR_CYCLES = MAP_ENTRIES;
  localparam int HISTORY = (LOOKUP_LATENCY > MODEL_LATENCY) ? LOOKUP_LATENCY : MODEL_LATENCY;

  logic command_far;
  logic idle_restart;
  logic model_index_high;

  assign command_far = !command_rebase && highest_valid && (seq_diff(
      command_seq, highest
  ) > signed'(SEQ_BITS'(jump)));
  assign idle_restart = req_valid && !lookup_seq_error;
  assign model_index_high = access_model && (access_index >= MAP_INDEX_BITS'(ANTENNAS));

  // Cycles since reset, so that $past never looks across a reset
  int unsigned cycles_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < HISTORY) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Latencies
  // ---------------------------------------------------------------------------
  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> ##LOOKUP_LATENCY rsp_valid);

  a_lookup_response_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> cycles_since_reset >= LOOKUP_LATENCY && $past(
      req_valid, LOOKUP_LATENCY
  ));

  a_model_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_read |-> ##MODEL_LATENCY model_entry_valid);

  a_model_entry_has_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_entry_valid |-> cycles_since_reset >= MODEL_LATENCY && $past(
      model_read, MODEL_LATENCY
  ));

  // ---------------------------------------------------------------------------
  // Clear after reset
  // ---------------------------------------------------------------------------
  a_clear_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rst_n
  ) |-> !cleared [* CLEAR_CYCLES] ##1 cleared);

  a_cleared_stays :
  assert property (@(posedge clk) disable iff (!rst_n) cleared |=> cleared);

  a_unmapped_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !cleared |-> ##LOOKUP_LATENCY rsp_result != LOOKUP_ACCEPTED);

  a_no_map_read_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) !cleared |-> !lookup_read && !model_read);

  // ---------------------------------------------------------------------------
  // Packets in flight and epoch atomicity
  // ---------------------------------------------------------------------------
  for (genvar copy = 0; copy < 2; copy++) begin : g_flight
    logic [FLIGHT_BITS:0] gain;
    logic [FLIGHT_BITS:0] loss;

    assign gain = {1'b0, flight[copy]} + (FLIGHT_BITS + 1)'(lookup_counted && (lookup_copy == 1'(copy)));
    assign loss = (FLIGHT_BITS + 1)'(unmapped_valid && (unmapped_copy == 1'(copy)))
                + (FLIGHT_BITS + 1)'(done_valid && (done_copy == 1'(copy)));

    a_flight_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) gain >= loss);

    a_flight_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        gain - loss < (FLIGHT_BITS + 1)'(1 << FLIGHT_BITS));
  end

  a_swap_waits_for_old_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> flight[active] == '0);

  a_swap_not_with_old_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap |-> !(lookup_counted && (lookup_copy == active)));

  a_epoch_steps_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) swap |=> (epoch == $past(
      epoch
  ) + 1'b1) && (active != $past(
      active
  )));

  a_epoch_only_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) !swap |=> $stable(epoch) && $stable(active));

  a_no_old_copy_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      copying |-> !(model_read && (model_copy != active)) && !(lookup_read && (lookup_copy != active)));

  a_no_old_epoch_lookup_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire |=> !(lookup_counted && (lookup_copy == active)) until swap);

  // ---------------------------------------------------------------------------
  // Highest sequence
  // ---------------------------------------------------------------------------
  a_highest_moves_at_lookup_or_rebase :
  assert property (@(posedge clk) disable iff (!rst_n) !req_valid && !rebase_arm |=> $stable(
      highest
  ) && $stable(
      highest_valid
  ));

  // ---------------------------------------------------------------------------
  // Commands and table access
  // ---------------------------------------------------------------------------
  a_command_answer_needs_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      (command_refused || command_late) |-> command_valid);

  a_command_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(command_refused && command_late));

  a_command_refused_while_retiring :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_valid && busy && !armed |-> command_refused);

  a_command_refused_while_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_valid && armed && !command_rebase |-> command_refused);

  a_command_refused_far_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_valid && command_far |-> command_refused);

  a_command_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_valid && (!busy || (armed && command_rebase)) && !command_far |-> !command_refused);

  a_command_arms :
  assert property (@(posedge clk) disable iff (!rst_n) command_valid && !command_refused |=> busy);

  a_boundary_only_at_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(command_valid && !command_refused) |=> $stable(
      boundary
  ));

  a_rebase_replaces_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_valid && armed && command_rebase
      |=> armed && !retired_valid && highest_valid && $stable(
      epoch
  ) && (boundary == $past(
      command_seq
  )) && (highest == $past(
      command_seq
  ) - 1'b1));

  a_done_ends_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> !busy);

  // ---------------------------------------------------------------------------
  // Idle retirement
  // ---------------------------------------------------------------------------
  a_idle_restarts_at_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) idle_restart |=> idle == '0);

  a_idle_held_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flight[active] != '0) && !unmapped_valid && !done_valid |=> idle == '0);

  a_idle_counts_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !idle_restart && (flight[active] == '0) && (idle != '1) |=> idle == $past(
      idle
  ) + 1'b1);

  a_idle_retire_conditions :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire && !retire_by_lookup
      |-> !idle_restart && (idle_limit != '0) && (idle >= idle_limit - 1'b1)
          && (seq_diff(
      boundary, highest
  ) <= 1));

  a_idle_retires :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && !command_valid && !req_valid && !unmapped_valid && (flight[active] == '0)
      && (idle_limit != '0) && (idle >= idle_limit - 1'b1) && (seq_diff(
      boundary, highest
  ) <= 1) |-> retire);

  // ---------------------------------------------------------------------------
  // Table access and copy-back
  // ---------------------------------------------------------------------------
  a_no_shadow_write_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) access_write |-> !busy);

  a_write_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n) access_write |-> access_done);

  a_write_refused_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_done && (access_op == TABLE_OP_WRITE) && busy |-> access_refused);

  a_write_accepted_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_done && (access_op == TABLE_OP_WRITE) && !busy && !model_index_high
      |-> !access_refused && access_write);

  a_access_done_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) access_done |-> access_valid);

  a_access_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) access_done |=> !access_done);

  a_access_yields_to_weight_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_issue
      |-> !(access_model ? model_weight_use[access_copy] : map_weight_use[access_copy]));

  a_access_yields_to_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_issue |-> !(access_model ? model_copy_use[access_copy] : map_copy_use[access_copy]));

  a_copy_only_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (map_copy_read || map_copy_write || model_copy_read || model_copy_write) |-> copying);

endmodule
