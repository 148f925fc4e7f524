// =============================================================================
// cpr_dd_search_check.sv : result hand-over, history RAM and record assertions
// =============================================================================

module cpr_dd_search_check
  import cpr_dd_pkg::*;
#(
    parameter int CHANNELS = 256,
    parameter int TRIALS   = 64,
    parameter int WIDTHS   = 6
) (
    input logic clk,
    input logic rst_n,

    input figure_t     thresh,
    input run_length_t run_max,

    input logic                              valid,
    input logic                              ready,
    input result_kind_e                      kind,
    input logic                              buffer,
    input seq_t                              output_time,
    input epoch_t                            epoch,
    input logic                              read,
    input logic                              read_buffer,
    input logic         [$clog2(TRIALS)-1:0] read_trial,
    input logic                              done,
    input logic                              done_buffer,

    input logic    record_valid,
    input record_t record,
    input events_t events,

    input logic                      clearing,
    input logic                      ram_enable,
    input logic                      ram_write,
    input logic [$clog2(TRIALS)+1:0] ram_address
);

  localparam int TRIAL_BITS = $clog2(TRIALS);
  localparam int BOXCAR_BITS = VALUE_BITS + $clog2(CHANNELS) + WIDTHS - 1;
  localparam int BOXCAR_FIELD_BITS = 32;
  localparam int COUNT_BITS = 16;
  // A pass gives its buffer back within eight cycles per trial, plus one
  // trial time for the pipeline
  localparam int CYCLES_PER_TRIAL = 8;
  localparam int HOLD_LIMIT = (TRIALS + 1) * CYCLES_PER_TRIAL;
  localparam int RAM_WORDS = TRIALS * 4;
  localparam figure_t THRESH_MIN = figure_t'(-(2 ** (FIGURE_BITS - 1)));

  typedef logic [TRIAL_BITS-1:0] trial_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  logic accept;

  assign accept = valid && ready;

  // ---------------------------------------------------------------------------
  // Events and the clear after reset
  // ---------------------------------------------------------------------------
  count_t cycles_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset <= '0;
    end else if (cycles_since_reset != '1) begin
      cycles_since_reset <= cycles_since_reset + 1'b1;
    end
  end

  a_no_events :
  assert property (@(posedge clk) disable iff (!rst_n) events == '0);

  a_ready_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> 32'(cycles_since_reset) >= TRIALS);

  // ---------------------------------------------------------------------------
  // Result buffer hand-over
  // ---------------------------------------------------------------------------
  // A pass event holds its buffer from its acceptance to its done. The give
  // back of one buffer and the acceptance of the next event share a cycle.
  logic   held;
  logic   held_buffer;
  count_t reads;
  count_t held_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held        <= 1'b0;
      held_buffer <= 1'b0;
      reads       <= '0;
      held_cycles <= '0;
    end else begin
      if (read) begin
        reads <= reads + 1'b1;
      end
      if (held) begin
        held_cycles <= held_cycles + 1'b1;
      end
      if (done) begin
        held <= 1'b0;
      end
      if (accept && kind == RESULT_PASS) begin
        held        <= 1'b1;
        held_buffer <= buffer;
        reads       <= '0;
        held_cycles <= '0;
      end
    end
  end

  a_read_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> held && read_buffer == held_buffer);

  a_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      read |-> 32'(reads) < TRIALS && read_trial == trial_t'(reads));

  a_done_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> held && done_buffer == held_buffer && 32'(reads) == TRIALS);

  a_accept_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !held || done);

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> 32'(held_cycles) < HOLD_LIMIT);

  // ---------------------------------------------------------------------------
  // History RAM
  // ---------------------------------------------------------------------------
  // Outside the clear every word is written back exactly once after each
  // read of it, and not read again before.
  logic [RAM_WORDS-1:0] word_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_open <= '0;
    end else if (ram_enable && !clearing) begin
      word_open[ram_address] <= !ram_write;
    end
  end

  a_clear_writes :
  assert property (@(posedge clk) disable iff (!rst_n) clearing |-> ram_enable && ram_write);

  a_single_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_enable && !ram_write |-> !word_open[ram_address] && !clearing);

  a_write_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_enable && ram_write && !clearing |-> word_open[ram_address]);

  // ---------------------------------------------------------------------------
  // Record attribution
  // ---------------------------------------------------------------------------
  // The last record of an event leaves in the cycle after the next event is
  // accepted, and the first record of an event leaves a whole trial later.
  // Records are therefore charged to the event accepted before the previous
  // cycle.
  logic         accept_q;
  logic         pending_seen;
  result_kind_e pending_kind;
  seq_t         pending_time;
  epoch_t       pending_epoch;
  figure_t      pending_thresh;
  run_length_t  pending_run_max;
  logic         current_seen;
  result_kind_e current_kind;
  seq_t         current_time;
  epoch_t       current_epoch;
  figure_t      current_thresh;
  run_length_t  current_run_max;
  logic         record_seen;
  trial_t       last_trial;
  count_t       record_count;
  logic         every_trial;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_q     <= 1'b0;
      pending_seen <= 1'b0;
      current_seen <= 1'b0;
      record_seen  <= 1'b0;
      last_trial   <= '0;
      record_count <= '0;
    end else begin
      accept_q <= accept;
      if (accept) begin
        pending_seen    <= 1'b1;
        pending_kind    <= kind;
        pending_time    <= output_time;
        pending_epoch   <= epoch;
        pending_thresh  <= thresh;
        pending_run_max <= run_max;
      end
      if (accept_q) begin
        current_seen    <= pending_seen;
        current_kind    <= pending_kind;
        current_time    <= pending_time;
        current_epoch   <= pending_epoch;
        current_thresh  <= pending_thresh;
        current_run_max <= pending_run_max;
        record_seen     <= 1'b0;
        record_count    <= '0;
      end else if (record_valid) begin
        record_seen  <= 1'b1;
        last_trial   <= trial_t'(record.trial);
        record_count <= record_count + 1'b1;
      end
    end
  end

  assign every_trial = current_seen && current_kind == RESULT_PASS
      && current_thresh == THRESH_MIN && current_run_max == run_length_t'(1);

  a_record_in_event :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> current_seen);

  // At most one record per trial and event, in ascending trial order
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && record_seen |-> trial_t'(record.trial) > last_trial);

  a_every_trial_at_minimum :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_q && every_trial |-> 32'(record_count) + 32'(record_valid) == TRIALS);

  // ---------------------------------------------------------------------------
  // Record fields
  // ---------------------------------------------------------------------------
  seq_t peak_age;

  assign peak_age = current_time - record.output_time;

  a_record_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> record.reserved_flags == '0 && record.reserved_width == '0
      && record.reserved_trial == '0);

  a_record_ranges :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> 32'(record.trial) < TRIALS && 32'(record.width_code) < WIDTHS);

  a_record_boxcar_extended :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> record.boxcar[BOXCAR_FIELD_BITS-1:BOXCAR_BITS-1] == '0
      || record.boxcar[BOXCAR_FIELD_BITS-1:BOXCAR_BITS-1] == '1);

  a_record_skip_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && current_kind == RESULT_SKIP |-> record.flags.flag_cut_skip
      && record.flags.flag_skipped && !record.flags.flag_cut_rebase && !record.flags.flag_run_max);

  a_record_restart_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && current_kind == RESULT_RESTART |-> record.flags.flag_cut_rebase
      && !record.flags.flag_cut_skip && !record.flags.flag_run_max);

  a_record_pass_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && current_kind == RESULT_PASS |-> !record.flags.flag_cut_skip
      && !record.flags.flag_cut_rebase);

  a_record_run_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && current_kind == RESULT_PASS && record.flags.flag_run_max
      |-> record.run_length >= current_run_max);

  a_record_run_max_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && current_kind == RESULT_PASS && record.flags.flag_run_max
      |-> record.run_length != '0 && peak_age < seq_t'(record.run_length));

  // A run that ends on a miss ended at the output before this one
  a_record_run_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && current_kind == RESULT_PASS && !record.flags.flag_run_max
      |-> record.run_length != '0 && peak_age >= seq_t'(1)
      && peak_age <= seq_t'(record.run_length));

  // A run of one output is its own peak
  a_record_single_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && current_kind == RESULT_PASS && record.flags.flag_run_max
      && record.run_length == run_length_t'(1) |-> peak_age == '0
      && record.figure >= current_thresh && record.epoch == current_epoch);

endmodule
