// =============================================================================
// cpr_dd_report_check.sv : candidate FIFO and output stream assertions
// =============================================================================

module cpr_dd_report_check
  import cpr_dd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    record_valid,
    input record_t record,
    input events_t events,

    input logic                              push,
    input logic                              pop,
    input logic                              queue_valid,
    input logic [$clog2(RECORD_DEPTH+1)-1:0] queue_count,
    input logic                              out_valid,

    input logic                   tvalid,
    input logic                   tready,
    input logic [RECORD_BITS-1:0] tdata,
    input logic                   tlast
);

  localparam int HELD_BITS = $clog2(RECORD_DEPTH + 1);
  localparam int INDEX_BITS = $clog2(RECORD_DEPTH);

  typedef logic [HELD_BITS-1:0] held_t;
  typedef logic [INDEX_BITS-1:0] index_t;

  logic taken;

  assign taken = tvalid && tready;

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------
  // Every record that entered is kept here until it leaves, to check that
  // records leave in the order they entered and unchanged.
  held_t   held;
  index_t  write_index;
  index_t  read_index;
  record_t shadow      [RECORD_DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held        <= '0;
      write_index <= '0;
      read_index  <= '0;
    end else begin
      held <= held + held_t'(events.record) - held_t'(taken);
      if (events.record) begin
        shadow[write_index] <= record;
        write_index         <= write_index + 1'b1;
      end
      if (taken) begin
        read_index <= read_index + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(queue_count) < RECORD_DEPTH);

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> queue_valid);

  a_valid_follows_queue :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == queue_valid);

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(held) == 32'(queue_count) && 32'(held) <= RECORD_DEPTH);

  // ---------------------------------------------------------------------------
  // Record and drop events
  // ---------------------------------------------------------------------------
  a_record_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(events.record) + 32'(events.record_drop) == 32'(record_valid));

  a_drop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> events.record_drop == (32'(held) == RECORD_DEPTH));

  a_own_events_only :
  assert property (@(posedge clk) disable iff (!rst_n) (events.record || events.record_drop)
      || events == '0);

  a_push_is_record :
  assert property (@(posedge clk) disable iff (!rst_n) push == events.record);

  // ---------------------------------------------------------------------------
  // AXI4-Stream master
  // ---------------------------------------------------------------------------
  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid);

  a_hold_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ));

  a_last_with_every_record :
  assert property (@(posedge clk) disable iff (!rst_n) tlast == tvalid);

  a_valid_is_output_register :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid == out_valid);

  a_taken_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken |-> held != '0 && tdata == RECORD_BITS'(shadow[read_index]));

endmodule
