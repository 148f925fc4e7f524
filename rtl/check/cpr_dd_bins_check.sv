// =============================================================================
// cpr_dd_bins_check.sv : verdict queue, window and store write assertions
// =============================================================================

module cpr_dd_bins_check
  import cpr_dd_pkg::*;
#(
    parameter int RING_BINS = 512,
    parameter int PENDING   = 4
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    input logic                               packet_valid,
    input logic [$clog2(VERDICT_DEPTH+1)-1:0] queue_count,
    input logic                               head_valid,
    input logic                               judge,
    input logic                               stale,
    input logic [$clog2(VERDICT_DEPTH+3)-1:0] stale_count,
    input logic                               step_valid,
    input logic                               claim,

    input logic                         zero_push,
    input logic [$clog2(PENDING+1)-1:0] zero_count,
    input logic                         row_push,
    input logic [$clog2(PENDING+1)-1:0] row_count,
    input logic [          PENDING-1:0] entry_valid,

    input logic running,
    input seq_t newest,
    input seq_t cleared,
    input logic walk_valid,
    input seq_t walk_bin,
    input logic skip_request,
    input seq_t skip_floor,
    input logic floor_valid,
    input seq_t reader,
    input seq_t walk_position,
    input seq_t live_floor,
    input seq_t zero_bin,

    input logic store_write,
    input logic row_go,
    input logic zero_go,
    input logic walk_go,

    input logic taken,
    input logic fill,
    input logic late,
    input logic duplicate,
    input logic disabled_verdict,

    input logic release_valid,
    input logic gain_read,
    input logic emit_last,
    input logic counted
);

  seq_t last_walk;
  logic walked;

  always_ff @(posedge clk) begin
    if (!rst_n || restart || !running) begin
      walked <= 1'b0;
    end else if (walk_valid) begin
      walked    <= 1'b1;
      last_walk <= walk_bin;
    end
  end

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  // A packet comes at least P + 1 cycles after the one before and needs at
  // most GROUPS + 1 store cycles, so the verdict queue never fills.
  a_queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_valid |-> 32'(queue_count) < VERDICT_DEPTH);

  a_zero_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      zero_push |-> 32'(zero_count) < PENDING);

  a_row_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      row_push |-> 32'(row_count) < PENDING);

  a_rows_have_entries :
  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(
      entry_valid
  )) >= 32'(row_count));

  // ---------------------------------------------------------------------------
  // Verdicts
  // ---------------------------------------------------------------------------
  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {taken, fill, late, duplicate, disabled_verdict}
  ));

  a_verdict_after_judge :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (taken || fill || late || duplicate || disabled_verdict) |-> $past(
      judge
  ));

  a_no_judge_at_restart :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> !judge);

  // Packets looked up before a restart are all ahead of the new time base
  a_stale_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(stale_count) <= 32'(queue_count) + 32'(head_valid));

  a_stale_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) judge && stale |=> disabled_verdict);

  a_stale_leaves_window :
  assert property (@(posedge clk) disable iff (!rst_n) judge && stale |-> !claim ##1 !step_valid);

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  a_running_falls_at_restart :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      running
  ) |-> $past(
      restart
  ));

  a_newest_advances :
  assert property (@(posedge clk) disable iff (!rst_n || restart) $past(
      rst_n
  ) && $past(
      running
  ) && running && !$past(
      restart
  ) |-> seq_diff(
      newest, $past(newest)
  ) >= 0);

  // The walker takes the origin one cycle after running rises
  a_cleared_behind_newest :
  assert property (@(posedge clk) disable iff (!rst_n || restart) $past(
      rst_n
  ) && $past(
      running
  ) && running |-> seq_diff(
      cleared, newest
  ) <= 1);

  a_walk_closed :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      walk_valid |-> running && seq_diff(
      newest, walk_bin
  ) >= 0);

  a_walk_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || restart) walk_valid && walked |-> seq_diff(
      walk_bin, last_walk
  ) > 0);

  a_skip_floor_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      skip_request |-> running && seq_diff(
      skip_floor, newest
  ) <= OPEN_BINS - RING_BINS + 1);

  a_skip_floor_advances :
  assert property (@(posedge clk) disable iff (!rst_n || restart) $past(
      rst_n
  ) && $past(
      floor_valid
  ) && !$past(
      restart
  ) |-> floor_valid && seq_diff(
      skip_floor, $past(skip_floor)
  ) >= 0);

  // The walker clears no bin older than newest + L - W + 1, whose slot may
  // hold an open bin, and no slot is cleared before its last reader is done
  a_walker_clears_live_bins :
  assert property (@(posedge clk) disable iff (!rst_n || restart) walk_go |-> seq_diff(
      walk_position, live_floor
  ) >= 0 && seq_diff(
      reader, walk_position - RING_BINS
  ) > 0);

  a_zero_after_reader :
  assert property (@(posedge clk) disable iff (!rst_n || restart) zero_go |-> seq_diff(
      reader, zero_bin - RING_BINS
  ) > 0);

  // ---------------------------------------------------------------------------
  // Store writes and releases
  // ---------------------------------------------------------------------------
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({row_go, zero_go, walk_go}));

  a_write_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> store_write == $past(
      row_go || zero_go || walk_go
  ));

  a_release_after_last_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_last && counted |-> gain_read && release_valid);

endmodule
