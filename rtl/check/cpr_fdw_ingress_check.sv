// =============================================================================
// cpr_fdw_ingress_check.sv : input framing, lookup and credit assertions
// =============================================================================

module cpr_fdw_ingress_check
  import cpr_fdw_pkg::*;
#(
    parameter int DELAY_STAGES = 5
) (
    input logic       clk,
    input logic       rst_n,
    input size_code_e size,

    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic s_axis_tlast,

    input input_stop_t input_stop_limit,
    input logic        stop,
    input logic        enter_valid,

    input logic lookup_req_valid,
    input logic lookup_rsp_valid,

    input logic beat_valid,
    input logic beat_first,
    input logic beat_last,
    input logic beat_new_antenna,
    input antenna_t beat_antenna,

    input logic data_valid,
    input logic data_ready,
    input logic data_header,
    input logic data_last,

    input logic                                 fifo_push,
    input logic                                 fifo_push_header,
    input logic [$clog2(DATA_FIFO_DEPTH+1)-1:0] fifo_count,
    input logic [$clog2(DATA_FIFO_DEPTH+1)-1:0] occupancy,
    input logic [             DELAY_STAGES-1:0] stage_valid,
    input logic                                 epoch_valid,

    input logic malformed,
    input logic seq_error,
    input logic unmapped,
    input logic stale,
    input logic input_stop,
    input logic idle
);

  localparam int LOOKUP_DELAY = 2;

  logic                             input_taken;
  logic                             expect_header;
  logic                             header_taken;
  int unsigned                      payload_beats;
  int unsigned                      descriptor_count;
  antenna_t                         previous_antenna;
  int unsigned                      pop_count;
  logic                             pop_open;

  logic        [  LOOKUP_DELAY-1:0] header_history;
  logic        [LOOKUP_LATENCY-1:0] request_history;

  assign payload_beats = 1 << payload_log2(size);
  assign input_taken   = s_axis_tvalid && s_axis_tready;
  assign header_taken  = input_taken && expect_header;

  // ---------------------------------------------------------------------------
  // Input stop reference
  // ---------------------------------------------------------------------------
  // The wait count is kept here from the input pins alone. It restarts at
  // every beat taken and holds while tready is low.
  logic        packet_open;
  logic        stop_tail;
  int unsigned open_beats;
  int unsigned wait_cycles;
  int unsigned pad_left;
  logic        input_waiting;
  logic        limit_reached;

  assign input_waiting = packet_open && s_axis_tready && !s_axis_tvalid;
  assign limit_reached = (input_stop_limit != '0) && (wait_cycles + 1 >= 32'(input_stop_limit));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
      stop_tail   <= 1'b0;
      open_beats  <= 0;
      wait_cycles <= 0;
      pad_left    <= 0;
    end else begin
      if (header_taken) begin
        packet_open <= !s_axis_tlast;
        open_beats  <= 0;
        wait_cycles <= 0;
      end else if (packet_open && input_taken) begin
        packet_open <= !s_axis_tlast && (open_beats + 1 < payload_beats);
        open_beats  <= open_beats + 1;
        wait_cycles <= 0;
      end else if (packet_open && stop) begin
        packet_open <= 1'b0;
        wait_cycles <= 0;
      end else if (input_waiting) begin
        wait_cycles <= wait_cycles + 1;
      end

      if (stop) begin
        stop_tail <= 1'b1;
        pad_left  <= payload_beats - open_beats;
      end else begin
        if (stop_tail && input_taken && s_axis_tlast) begin
          stop_tail <= 1'b0;
        end
        if (pad_left != 0 && enter_valid) begin
          pad_left <= pad_left - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_header    <= 1'b1;
      descriptor_count <= 0;
      pop_count        <= 0;
      pop_open         <= 1'b0;
      header_history   <= '0;
      request_history  <= '0;
    end else begin
      header_history  <= {header_history[LOOKUP_DELAY-2:0], header_taken};
      request_history <= {request_history[LOOKUP_LATENCY-2:0], lookup_req_valid};
      if (input_taken) begin
        expect_header <= s_axis_tlast;
      end
      if (beat_valid) begin
        descriptor_count <= beat_last ? 0 : descriptor_count + 1;
        previous_antenna <= beat_antenna;
      end
      if (data_valid && data_ready) begin
        pop_open  <= !(data_last && !data_header);
        pop_count <= data_header ? 0 : pop_count + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  a_lookup_after_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_req_valid |-> header_history[LOOKUP_DELAY-1]);

  a_lookup_response_timed :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_req_valid |-> ##LOOKUP_LATENCY lookup_rsp_valid);

  a_lookup_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_rsp_valid |-> request_history[LOOKUP_LATENCY-1]);

  // ---------------------------------------------------------------------------
  // Credit and FIFO
  // ---------------------------------------------------------------------------
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy) <= DATA_FIFO_DEPTH);

  a_occupancy_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(occupancy) == 32'(fifo_count) + 32'($countones(
      stage_valid
  )));

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push |-> 32'(fifo_count) < DATA_FIFO_DEPTH);

  a_epoch_with_header :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid && data_header |-> epoch_valid);

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid && !data_ready |=> data_valid && $stable(
      data_header
  ) && $stable(
      data_last
  ));

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !data_valid && occupancy == '0);

  // ---------------------------------------------------------------------------
  // Framing to P on the FIFO read side
  // ---------------------------------------------------------------------------
  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid && !pop_open |-> data_header);

  a_no_header_inside :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid && pop_open |-> !data_header);

  a_last_at_p :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid && pop_open |-> data_last == (pop_count == payload_beats - 1));

  a_header_not_last :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid && data_header |-> !data_last);

  // ---------------------------------------------------------------------------
  // Descriptors, one per payload beat written
  // ---------------------------------------------------------------------------
  a_descriptor_with_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid == (fifo_push && !fifo_push_header));

  a_descriptor_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_first == (descriptor_count == 0));

  a_descriptor_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_last == (descriptor_count == payload_beats - 1));

  a_descriptor_new_antenna :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_first |-> beat_new_antenna);

  // A model read is made exactly where the antenna changes
  a_descriptor_antenna_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_first |-> beat_new_antenna == (beat_antenna != previous_antenna));

  a_header_between_packets :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && fifo_push_header |-> descriptor_count == 0);

  // ---------------------------------------------------------------------------
  // Input stop limit
  // ---------------------------------------------------------------------------
  // A packet is stopped exactly when its wait count reaches the limit, so a
  // stalled output, which holds tready low, never stops it.
  a_stop_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n) stop == (input_waiting && limit_reached));

  a_stop_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> s_axis_tready && !s_axis_tvalid);

  a_stop_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> input_stop == $past(stop));

  // The zero beats enter one per cycle while the credit has room, so the
  // packet's input ends within P cycles of the stop at an output that moves.
  a_stop_pads_at_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      pad_left != 0 && 32'(occupancy) < DATA_FIFO_DEPTH |-> enter_valid);

  a_stop_ready_low_while_padding :
  assert property (@(posedge clk) disable iff (!rst_n) pad_left != 0 |-> !s_axis_tready);

  // The late tail is taken at full rate and never enters the delay line
  a_tail_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_tail && pad_left == 0 |-> s_axis_tready);

  a_tail_not_entered :
  assert property (@(posedge clk) disable iff (!rst_n) stop_tail && pad_left == 0 |-> !enter_valid);

  a_no_header_in_tail :
  assert property (@(posedge clk) disable iff (!rst_n) stop_tail |-> !header_taken);

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  a_one_drop_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {malformed, seq_error, unmapped, stale}
  ));

endmodule
