// =============================================================================
// cpr_dd_sweep_results.sv : result buffers and event queue to the search
// =============================================================================

module cpr_dd_sweep_results
  import cpr_dd_pkg::*;
#(
    parameter int TRIALS      = 64,
    parameter int TRIAL_BITS  = 6,
    parameter int SUM_BITS    = 24,
    parameter int EVENT_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Sums of the last group
    input  logic                         write_valid,
    input  logic        [TRIAL_BITS-1:0] write_trial,
    input  logic signed [  SUM_BITS-1:0] write_sum,
    output logic                         fill_free,

    // Events in time order
    input  logic                               hand_over,
    input  seq_t                               hand_time,
    input  epoch_t                             hand_epoch,
    input  logic                               hand_incomplete,
    input  logic   [               TRIALS-1:0] hand_clamped,
    input  logic                               skip,
    input  seq_t                               skip_first,
    input  seq_t                               skip_count,
    input  logic                               restart_event,
    output logic   [$clog2(EVENT_DEPTH+1)-1:0] event_count,

    cpr_dd_result_if.sweep results
);

  localparam int INDEX_BITS = $clog2(EVENT_DEPTH);
  localparam int COUNT_BITS = $clog2(EVENT_DEPTH + 1);

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic signed [SUM_BITS-1:0] sum_t;

  typedef struct packed {
    result_kind_e kind;
    logic         buffer;
    seq_t         output_time;
    seq_t         count;
  } entry_t;

  function automatic index_t advance(input index_t index, input count_t offset);
    logic [COUNT_BITS:0] position;
    position = (COUNT_BITS + 1)'(index) + (COUNT_BITS + 1)'(offset);
    if (position >= (COUNT_BITS + 1)'(EVENT_DEPTH)) begin
      position = position - (COUNT_BITS + 1)'(EVENT_DEPTH);
    end
    return index_t'(position);
  endfunction

  function automatic index_t retreat(input index_t index);
    return (index == '0) ? index_t'(EVENT_DEPTH - 1) : index - index_t'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // Buffer ownership
  // ---------------------------------------------------------------------------
  logic       fill_q;
  logic [1:0] full_q;

  assign fill_free = !full_q[fill_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
      full_q <= '0;
    end else begin
      if (hand_over) begin
        fill_q <= !fill_q;
      end
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (hand_over && (fill_q == 1'(buffer))) begin
          full_q[buffer] <= 1'b1;
        end else if (results.done && (results.done_buffer == 1'(buffer))) begin
          full_q[buffer] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sums
  // ---------------------------------------------------------------------------
  sum_t                sums_q      [2] [TRIALS];
  epoch_t              epoch_q     [2];
  logic                incomplete_q[2];
  logic   [TRIALS-1:0] clamped_q   [2];

  always_ff @(posedge clk) begin
    if (write_valid) begin
      sums_q[fill_q][write_trial] <= write_sum;
    end
    if (hand_over) begin
      epoch_q[fill_q]      <= hand_epoch;
      incomplete_q[fill_q] <= hand_incomplete;
      clamped_q[fill_q]    <= hand_clamped;
    end
  end

  always_ff @(posedge clk) begin
    if (results.read) begin
      results.read_sum <= sums_q[results.read_buffer][results.read_trial];
    end
  end

  // ---------------------------------------------------------------------------
  // Event queue
  // ---------------------------------------------------------------------------
  // Events that the search could not tell apart are merged at the tail: a
  // skip into a skip, a restart into a restart, and a restart after a
  // restart and a skip drops that skip. With at most two passes queued this
  // bounds the queue at 12 entries, and 16 are kept. The head is never
  // changed while shown.
  entry_t entries_q[EVENT_DEPTH];
  index_t head_q;
  count_t count_q;
  index_t tail_q;
  index_t before_tail_q;
  index_t write_index_q;
  entry_t head;
  result_kind_e tail_kind;
  seq_t tail_count;
  result_kind_e before_tail_kind;
  logic pop;
  logic tail_behind_head;
  logic merge_skip;
  logic drop_restart;
  logic remove_skip;
  logic append;
  entry_t append_entry;

  assign head = entries_q[head_q];
  assign tail_kind = entries_q[tail_q].kind;
  assign tail_count = entries_q[tail_q].count;
  assign before_tail_kind = entries_q[before_tail_q].kind;
  assign pop = results.valid && results.ready;
  assign tail_behind_head = (count_q >= count_t'(2));

  assign merge_skip = skip && tail_behind_head && (tail_kind == RESULT_SKIP);
  assign drop_restart = restart_event && (count_q != '0) && (tail_kind == RESULT_RESTART);
  assign remove_skip = restart_event && !drop_restart && tail_behind_head
                    && (tail_kind == RESULT_SKIP)
                    && (before_tail_kind == RESULT_RESTART);
  assign append = hand_over || (skip && !merge_skip) || (restart_event && !drop_restart
                                                                       && !remove_skip);

  always_comb begin
    append_entry = '{kind: RESULT_RESTART, buffer: 1'b0, output_time: '0, count: '0};
    if (hand_over) begin
      append_entry = '{kind: RESULT_PASS, buffer: fill_q, output_time: hand_time, count: '0};
    end else if (skip) begin
      append_entry = '{
          kind: RESULT_SKIP,
          buffer: 1'b0,
          output_time: skip_first,
          count: skip_count
      };
    end
  end

  always_ff @(posedge clk) begin
    if (append) begin
      entries_q[write_index_q] <= append_entry;
    end else if (merge_skip) begin
      entries_q[tail_q].count <= tail_count + skip_count;
    end
  end

  // The write slot, the tail and the entry before it are kept in registers
  // rather than added up from head and count, to keep that sum out of the
  // merge decision. A pop leaves all three alone, and so does an append in
  // the cycle of a removal, which the sweep never asks for.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index_q <= '0;
      tail_q        <= index_t'(EVENT_DEPTH - 1);
      before_tail_q <= index_t'(EVENT_DEPTH - 2);
    end else if (append && !remove_skip) begin
      write_index_q <= advance(write_index_q, count_t'(1));
      tail_q        <= write_index_q;
      before_tail_q <= tail_q;
    end else if (remove_skip && !append) begin
      write_index_q <= tail_q;
      tail_q        <= before_tail_q;
      before_tail_q <= retreat(before_tail_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop) begin
        head_q <= advance(head_q, count_t'(1));
      end
      count_q <= count_q + count_t'(append) - count_t'(pop) - count_t'(remove_skip);
    end
  end

  assign event_count         = count_q;

  // ---------------------------------------------------------------------------
  // Result port
  // ---------------------------------------------------------------------------
  assign results.valid       = (count_q != '0);
  assign results.kind        = head.kind;
  assign results.buffer      = head.buffer;
  assign results.output_time = head.output_time;
  assign results.skip_count  = (head.kind == RESULT_SKIP) ? head.count : '0;
  assign results.epoch       = (head.kind == RESULT_PASS) ? epoch_q[head.buffer] : '0;
  assign results.incomplete  = (head.kind == RESULT_PASS) && incomplete_q[head.buffer];
  assign results.clamped     = (head.kind == RESULT_PASS) ? clamped_q[head.buffer] : '0;

endmodule
