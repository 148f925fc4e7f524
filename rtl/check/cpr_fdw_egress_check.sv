// =============================================================================
// cpr_fdw_egress_check.sv : output protocol, framing and header assertions
// =============================================================================

module cpr_fdw_egress_check
  import cpr_fdw_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input size_code_e size,

    input logic in_ready,
    input logic first_beat_ready,

    input logic push,
    input logic push_header,
    input logic push_last,

    input logic  tvalid,
    input logic  tready,
    input beat_t tdata,
    input keep_t tkeep,
    input logic  tlast,

    input logic packet_out,
    input logic idle
);

  logic               output_taken;
  logic               expect_header;
  int unsigned        beat_count;
  int unsigned        payload_beats;
  logic        [19:0] header_total;
  logic        [16:0] header_folded;
  logic        [15:0] header_sum;

  assign output_taken  = tvalid && tready;
  assign payload_beats = 1 << payload_log2(size);

  always_comb begin
    header_total = '0;
    for (int word = 0; word < HDR_WORDS; word++) begin
      header_total = header_total + 20'(header_word(tdata, word));
    end
    header_folded = 17'(header_total[15:0]) + 17'(header_total[19:16]);
    header_sum    = header_folded[15:0] + 16'(header_folded[16]);
  end

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_header <= 1'b1;
      beat_count    <= 0;
    end else if (output_taken) begin
      expect_header <= tlast;
      beat_count    <= tlast ? 0 : beat_count + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Gap-free packets
  // ---------------------------------------------------------------------------
  // A packet whose beats entered the data FIFO in consecutive cycles, which
  // is the case for every accepted packet whose input had no gap, is marked
  // here and checked at the output in the order the packets leave.
  localparam int MARK_DEPTH = 16;
  localparam int MARK_BITS = $clog2(MARK_DEPTH);

  logic [MARK_DEPTH-1:0] mark;
  logic [ MARK_BITS-1:0] mark_write;
  logic [ MARK_BITS-1:0] mark_read;
  logic [ MARK_BITS-1:0] push_slot;
  logic [ MARK_BITS-1:0] out_slot;
  logic                  push_open;
  logic                  out_open;

  // A mark is cleared at the first cycle without a push inside its packet,
  // which comes before any output gap that it causes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_write <= '0;
      mark_read  <= '0;
      push_slot  <= '0;
      out_slot   <= '0;
      push_open  <= 1'b0;
      out_open   <= 1'b0;
    end else begin
      if (push && push_header) begin
        push_open        <= 1'b1;
        push_slot        <= mark_write;
        mark[mark_write] <= 1'b1;
        mark_write       <= mark_write + 1'b1;
      end else if (push && push_last) begin
        push_open <= 1'b0;
      end else if (push_open && !push) begin
        mark[push_slot] <= 1'b0;
      end

      if (output_taken && expect_header) begin
        out_open  <= 1'b1;
        out_slot  <= mark_read;
        mark_read <= mark_read + 1'b1;
      end else if (output_taken && tlast) begin
        out_open <= 1'b0;
      end
    end
  end

  a_header_waits_for_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && expect_header |-> first_beat_ready);

  a_gap_free_output :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && out_open && mark[out_slot] && $past(
      tready
  ) |-> tvalid);

  a_marks_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      MARK_BITS'(mark_write - mark_read) != MARK_BITS'(MARK_DEPTH - 1));

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid);

  // ---------------------------------------------------------------------------
  // AXI4-Stream master
  // ---------------------------------------------------------------------------
  a_hold_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ));

  a_keep_all :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tkeep == '1);

  a_packet_out :
  assert property (@(posedge clk) disable iff (!rst_n) packet_out == (output_taken && tlast));

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !tvalid);

  // The input is always ready one cycle after the output was ready, which is
  // the full-throughput condition of the skid entry.
  a_full_throughput :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $past(tready) |-> in_ready);

  a_skid_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready |-> tvalid);

  // ---------------------------------------------------------------------------
  // Framing and header
  // ---------------------------------------------------------------------------
  a_last_at_p :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid |-> tlast == (beat_count == payload_beats));

  a_header_weighted :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && expect_header |-> tdata[8*HDR_ENGINE_FLAGS_BYTE+FLAG_WEIGHTED_BIT]);

  a_header_checksum :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && expect_header |-> header_sum == 16'hFFFF);

endmodule
