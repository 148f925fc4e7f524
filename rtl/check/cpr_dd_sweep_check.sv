// =============================================================================
// cpr_dd_sweep_check.sv : next output, pass and result buffer assertions
// =============================================================================

module cpr_dd_sweep_check
  import cpr_dd_pkg::*;
#(
    parameter int GROUPS       = 8,
    parameter int BANKS        = 32,
    parameter int TRIALS       = 64,
    parameter int RING_BINS    = 512,
    parameter int ADDRESS_BITS = 12,
    parameter int EVENT_DEPTH  = 16
) (
    input logic  clk,
    input logic  rst_n,
    input logic  restart,
    input klim_t klim,

    input logic running,
    input seq_t origin,
    input seq_t newest,
    input seq_t cleared,
    input logic skip_request,
    input seq_t skip_floor,
    input seq_t reader,

    input logic         started,
    input seq_t         next_output,
    input logic   [1:0] state,
    input logic         pass_start,
    input logic         pass_done,
    input logic         skip_take,
    input logic         abort,
    input logic         load,
    input epoch_t       start_epoch,
    input epoch_t       pass_epoch,
    input logic         fetch,
    input logic         fetch_busy,
    input logic         sum_valid,
    input logic         fill_free,

    input logic                               store_read,
    input logic                               store_read_taken,
    input logic [BANKS-1:0][ADDRESS_BITS-1:0] read_address,

    input logic                                     result_valid,
    input logic                                     result_ready,
    input result_kind_e                             result_kind,
    input logic                                     result_buffer,
    input seq_t                                     result_time,
    input seq_t                                     result_skip_count,
    input epoch_t                                   result_epoch,
    input logic                                     result_incomplete,
    input logic         [               TRIALS-1:0] result_clamped,
    input logic                                     result_done,
    input logic                                     result_done_buffer,
    input logic         [$clog2(EVENT_DEPTH+1)-1:0] event_count,
    input logic         [                      6:0] clamped_count
);

  localparam int SLOT_BITS = $clog2(RING_BINS);
  localparam int GROUP_SHIFT = $clog2(GROUPS);
  // Two pass states of the unit, PASS_IDLE and PASS_DRAIN
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_DRAIN = 2'd3;
  // The multiplier keeps ahead of the sweep when a group has enough trials
  localparam bit TIMED = (BANKS + 8 <= TRIALS);
  localparam int PASS_LIMIT = GROUPS * TRIALS + 32;

  typedef logic [SLOT_BITS-1:0] slot_t;

  logic reset_released;

  always_ff @(posedge clk) begin
    reset_released <= rst_n;
  end

  // ---------------------------------------------------------------------------
  // Buffer ownership reference
  // ---------------------------------------------------------------------------
  // Kept from hand-overs and done pulses alone: the buffer being filled
  // alternates at each hand-over and is owned by the search until its done.
  logic       fill_reference;
  logic [1:0] owned_by_search;
  logic       pass_open;
  int         pass_cycles;
  int         stolen_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_reference  <= 1'b0;
      owned_by_search <= '0;
      pass_open       <= 1'b0;
      pass_cycles     <= 0;
      stolen_cycles   <= 0;
    end else begin
      if (pass_done) begin
        fill_reference <= !fill_reference;
      end
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (pass_done && (fill_reference == 1'(buffer))) begin
          owned_by_search[buffer] <= 1'b1;
        end else if (result_done && (result_done_buffer == 1'(buffer))) begin
          owned_by_search[buffer] <= 1'b0;
        end
      end
      if (pass_start) begin
        pass_open     <= 1'b1;
        pass_cycles   <= 0;
        stolen_cycles <= 0;
      end else begin
        if (pass_done || abort) begin
          pass_open <= 1'b0;
        end
        pass_cycles <= pass_cycles + 1;
        if (store_read && !store_read_taken) begin
          stolen_cycles <= stolen_cycles + 1;
        end
      end
    end
  end

  // A pass starts only with a free buffer and writes only into it
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start |-> !owned_by_search[fill_reference] && fill_free);

  assert property (@(posedge clk) disable iff (!rst_n)
      sum_valid && !abort |-> !owned_by_search[fill_reference]);

  // The search gives back only buffers it holds, and is shown only those
  assert property (@(posedge clk) disable iff (!rst_n)
      result_done |-> owned_by_search[result_done_buffer]);

  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && (result_kind == RESULT_PASS) |-> owned_by_search[result_buffer]);

  // Hand-over only at the end of an open pass, never after its abort
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_done |-> pass_open && (state == STATE_DRAIN));

  if (TIMED) begin : g_pass_time
    assert property (@(posedge clk) disable iff (!rst_n)
        pass_done |-> pass_cycles - stolen_cycles <= PASS_LIMIT);
  end

  // ---------------------------------------------------------------------------
  // Next output
  // ---------------------------------------------------------------------------
  // Loaded from the origin once, then moved only by a pass or a skip
  assert property (@(posedge clk) disable iff (!rst_n)
      running && !started && !restart |=> next_output == $past(
      origin
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      started && running && !restart && !skip_take && !pass_done |=>
      next_output == $past(
      next_output
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      started && running && !restart && !skip_take && pass_done |=>
      next_output == $past(
      next_output
  ) + 1'b1);

  assert property (@(posedge clk) disable iff (!rst_n)
      skip_take |-> skip_request && running && (seq_diff(
      skip_floor, reader
  ) > 0));

  assert property (@(posedge clk) disable iff (!rst_n)
      started && running && !restart && skip_take |=> next_output == $past(
      skip_floor
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      restart |=> !started && (state == STATE_IDLE) && (reader == '0));

  assert property (@(posedge clk) disable iff (!rst_n) !running |-> reader == '0);

  // A pass starts only on a due output
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> (seq_diff(
      newest, next_output
  ) >= SEQ_BITS'(klim)) && (seq_diff(
      cleared, next_output + SEQ_BITS'(klim)
  ) > 0));

  // ---------------------------------------------------------------------------
  // Slopes and reads
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> !fetch_busy);

  // Every group of a pass is swept with the slopes of the pass's epoch
  assert property (@(posedge clk) disable iff (!rst_n)
      load && (state != STATE_IDLE) |-> start_epoch == pass_epoch);

  // A refused read waits with its addresses unchanged
  assert property (@(posedge clk) disable iff (!rst_n)
      store_read && !store_read_taken && !abort |=> store_read && $stable(
      read_address
  ));

  // Every bank reads a slot of bins t .. t + KLIM
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_slot
    slot_t slot;
    slot_t offset;

    assign slot   = slot_t'(read_address[bank] >> GROUP_SHIFT);
    assign offset = slot - slot_t'(next_output);

    assert property (@(posedge clk) disable iff (!rst_n) store_read |-> 32'(offset) <= 32'(klim));
  end

  // ---------------------------------------------------------------------------
  // Result port
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_ready |=> result_valid
      && $stable(
      {result_kind, result_buffer, result_time, result_skip_count, result_epoch,
                  result_incomplete, result_clamped}
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && (result_kind == RESULT_SKIP) |-> result_skip_count != '0);

  assert property (@(posedge clk) disable iff (!rst_n) 32'(event_count) <= EVENT_DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(event_count) == EVENT_DEPTH) && !(result_valid && result_ready) |-> !pass_done);

  assert property (@(posedge clk) disable iff (!reset_released) 32'(clamped_count) <= TRIALS);

endmodule
