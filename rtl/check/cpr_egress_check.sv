// =============================================================================
// cpr_egress_check.sv : output port protocol and slot checks
// =============================================================================

module cpr_egress_check
  import cpr_pkg::*;
#(
    parameter int FIFO_DEPTH = 16,
    parameter int TAG_DEPTH  = 16,
    parameter int FREE_DEPTH = 8
) (
    input logic       clk,
    input logic       rst_n,
    input size_code_e size_code,

    input logic  tvalid,
    input logic  tready,
    input beat_t tdata,
    input keep_t tkeep,
    input logic  tlast,

    input logic    release_valid,
    input logic    release_ready,
    input stream_t release_stream,
    input logic    release_rsp_valid,
    input logic    release_rsp_fill,
    input slot_t   release_rsp_slot,
    input seq_t    release_rsp_seq,
    input route_t  release_rsp_route,
    input epoch_t  release_rsp_epoch,
    input logic    enabled,
    input logic    response_kept,

    input logic  read_valid,
    input slot_t read_slot,
    input logic  read_rsp_valid,
    input logic  free_valid,
    input logic  free_ready,
    input slot_t free_slot,

    input logic [$clog2(FIFO_DEPTH):0] fifo_count,
    input logic [ $clog2(TAG_DEPTH):0] tag_count,
    input logic [$clog2(FREE_DEPTH):0] free_count,
    input logic [$clog2(FREE_DEPTH):0] free_held,
    input logic [                 4:0] discard_total
);

  // ---------------------------------------------------------------------------
  // Packet tracking
  // ---------------------------------------------------------------------------
  logic                 in_packet;
  logic [          5:0] beats_taken;
  logic [          5:0] payload_count;
  logic                 outstanding;
  logic [SLOTS_MAX-1:0] owned;

  assign payload_count = 6'(payload_beats(size_code));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet   <= 1'b0;
      beats_taken <= '0;
      outstanding <= 1'b0;
      owned       <= '0;
    end else begin
      if (tvalid) begin
        in_packet <= !(tready && tlast);
      end
      if (tvalid && tready) begin
        beats_taken <= tlast ? '0 : beats_taken + 1'b1;
      end
      if (release_valid && release_ready) begin
        outstanding <= 1'b1;
      end else if (release_rsp_valid) begin
        outstanding <= 1'b0;
      end
      if (release_rsp_valid && !release_rsp_fill) begin
        owned[release_rsp_slot] <= 1'b1;
      end
      if (free_valid && free_ready) begin
        owned[free_slot] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Stream master
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ) && $stable(
      tkeep
  ))
  else $error("output beat withdrawn or changed under stall");

  assert property (@(posedge clk) disable iff (!rst_n) in_packet |-> tvalid)
  else $error("gap inside a started packet");

  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tkeep == '1)
  else $error("tkeep not all ones");

  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && tready |-> tlast == (beats_taken == payload_count))
  else $error("packet is not one header and P payload beats");

  assert property (@(posedge clk)
    !rst_n |-> !tvalid && !release_valid && !read_valid && !free_valid)
  else $error("valid driven in reset");

  // ---------------------------------------------------------------------------
  // Release requests
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid && !release_ready |=> release_valid && $stable(
      release_stream
  ))
  else $error("release request withdrawn or changed");

  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> !outstanding)
  else $error("second release request outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) release_rsp_valid |-> outstanding)
  else $error("release response without a request");

  // ---------------------------------------------------------------------------
  // Credits and queues
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= ($clog2(
      FIFO_DEPTH
  ) + 1)'(FIFO_DEPTH))
  else $error("output FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) tag_count <= ($clog2(
      TAG_DEPTH
  ) + 1)'(TAG_DEPTH) && !(read_rsp_valid && tag_count == '0))
  else $error("read tag overflow or response without a read");

  assert property (@(posedge clk) disable iff (!rst_n)
    free_count <= free_held && free_held <= ($clog2(
      FREE_DEPTH
  ) + 1)'(FREE_DEPTH))
  else $error("free queue overflow or reservation lost");

  assert property (@(posedge clk) disable iff (!rst_n) discard_total < 5'd31)
  else $error("discard backlog overflow");

  // ---------------------------------------------------------------------------
  // Slot ownership
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
    release_rsp_valid && !release_rsp_fill |-> !owned[release_rsp_slot])
  else $error("slot released twice to this output");

  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> owned[free_slot])
  else $error("free of a slot this output does not hold");

  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |-> owned[read_slot]
                   || (release_rsp_valid && !release_rsp_fill && release_rsp_slot == read_slot))
  else $error("read of a slot this output does not hold");

  // ---------------------------------------------------------------------------
  // Header rewrite
  // ---------------------------------------------------------------------------
  // Every kept answer becomes a packet while the output stays enabled, and
  // headers leave in answer order. Each header carries the sequence, fill
  // flag, route and epoch of its answer. The check ends for good when the
  // output is disabled after its first enable, because queued descriptors
  // are then dropped.
  typedef struct packed {
    seq_t   seq;
    logic   fill;
    route_t route;
    epoch_t epoch;
  } answer_t;

  answer_t answers[$];
  answer_t answer_head;
  /* verilator lint_off UNUSEDSIGNAL */  // version, size, flags and checksum are checked elsewhere
  header_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    answer_ready;
  logic    seen_enabled;
  logic    ever_disabled;
  logic    after_header;
  logic    header_beat;
  logic    header_match;

  assign header      = header_unpack(tdata);
  assign header_beat = tvalid && tready && !after_header;

  always_comb begin
    answer_ready = 1'b0;
    answer_head  = '0;
    if (answers.size() != 0) begin
      answer_ready = 1'b1;
      answer_head  = answers[0];
    end
  end

  assign header_match = answer_ready
                     && header.seq == answer_head.seq
                     && header.fill == answer_head.fill
                     && header.source == answer_head.route.source
                     && header.group == answer_head.route.group
                     && header.dest == answer_head.route.dest
                     && header.epoch == answer_head.epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_enabled  <= 1'b0;
      ever_disabled <= 1'b0;
      after_header  <= 1'b0;
      answers.delete();
    end else begin
      if (tvalid && tready) begin
        after_header <= !tlast;
      end
      if (enabled) begin
        seen_enabled <= 1'b1;
      end else if (seen_enabled) begin
        ever_disabled <= 1'b1;
      end
      if (header_beat && answer_ready) begin
        void'(answers.pop_front());
      end
      if (response_kept) begin
        answers.push_back('{
            seq: release_rsp_seq,
            fill: release_rsp_fill,
            route: release_rsp_route,
            epoch: release_rsp_epoch
        });
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || ever_disabled || !enabled)
    header_beat |-> header_match)
  else $error("output header differs from its release answer (seq %0d, epoch %0d)",
              $sampled(header.seq), $sampled(header.epoch));

endmodule
