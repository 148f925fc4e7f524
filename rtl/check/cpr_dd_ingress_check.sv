// =============================================================================
// cpr_dd_ingress_check.sv : input framing, lookup and transfer assertions
// =============================================================================

module cpr_dd_ingress_check
  import cpr_dd_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input size_code_e size,
    input logic       enable,
    input logic       restart,

    input logic [INPUT_STOP_BITS-1:0] input_stop,

    input logic  s_axis_tvalid,
    input logic  s_axis_tready,
    input logic  s_axis_tlast,
    input keep_t s_axis_tkeep,

    input logic           lookup_req_valid,
    input logic           lookup_rsp_valid,
    input lookup_result_e lookup_rsp_result,
    input logic           lookup_rsp_copy,
    input logic           lookup_rsp_counted,
    input logic           lookup_release_valid,
    input logic           lookup_release_copy,

    input logic packet_valid,
    input logic packet_copy,
    input logic packet_counted,

    input events_t events,

    input logic stop,
    input logic payload_open,
    input logic pipeline_busy,
    input logic good_framing,
    input logic result_known,
    input logic result_accepted,
    input logic response_current,
    input logic response_dropped,
    input logic failing_with_count,
    input logic stale_release,
    input logic handover_release,

    input logic [1:0] disabled_demand
);

  localparam int REQUEST_DELAY = 2;
  localparam int HANDOVER_DELAY = 6;
  localparam int COUNT_BITS = 32;

  typedef logic [COUNT_BITS-1:0] count_t;

  // Only the ingress fields of the bundle are checked here
  logic unused_events;
  assign unused_events = ^{
    events.taken,
    events.late,
    events.duplicate,
    events.fill,
    events.missing,
    events.saturated,
    events.clamped,
    events.skipped,
    events.record,
    events.record_drop,
    events.late_commit,
    events.refused,
    events.early_commit,
    events.discarded_bins,
    events.discarded_outputs,
    events.commit_done
  };

  logic   input_taken;
  logic   expect_header;
  logic   header_taken;
  count_t payload_beats;

  assign input_taken   = s_axis_tvalid && s_axis_tready;
  assign header_taken  = input_taken && expect_header;
  assign payload_beats = count_t'(1) << payload_log2(size);

  // ---------------------------------------------------------------------------
  // Reference state from the pins
  // ---------------------------------------------------------------------------
  // A packet is open from a header without tlast to its tlast or its payload
  // beat P - 1. Its wait count restarts at every beat taken.
  logic                        was_running_q;
  logic                        open_q;
  count_t                      open_beats_q;
  count_t                      wait_q;
  logic                        tail_q;
  logic                        input_waiting;
  logic                        stop_due;
  logic   [ REQUEST_DELAY-1:0] header_history;
  logic   [ REQUEST_DELAY-1:0] checked_history;
  logic   [LOOKUP_LATENCY-1:0] request_history;
  count_t                      since_transfer_q;

  assign input_waiting = open_q && s_axis_tready && !s_axis_tvalid;
  assign stop_due = input_waiting && (input_stop != '0) && (wait_q + 1 >= count_t'(input_stop));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_running_q    <= 1'b0;
      expect_header    <= 1'b1;
      open_q           <= 1'b0;
      open_beats_q     <= '0;
      wait_q           <= '0;
      tail_q           <= 1'b0;
      header_history   <= '0;
      checked_history  <= '0;
      request_history  <= '0;
      since_transfer_q <= '1;
    end else begin
      was_running_q <= 1'b1;
      header_history <= {header_history[REQUEST_DELAY-2:0], header_taken};
      checked_history <= {
        checked_history[REQUEST_DELAY-2:0],
        header_taken && enable && !s_axis_tlast && (s_axis_tkeep == '1)
      };
      request_history <= {request_history[LOOKUP_LATENCY-2:0], lookup_req_valid};
      if (input_taken) begin
        expect_header <= s_axis_tlast;
      end
      if (header_taken) begin
        open_q       <= !s_axis_tlast;
        open_beats_q <= '0;
        wait_q       <= '0;
      end else if (open_q && input_taken) begin
        open_q       <= !s_axis_tlast && (open_beats_q + 1 != payload_beats);
        open_beats_q <= open_beats_q + 1;
        wait_q       <= '0;
      end else if (stop_due) begin
        open_q <= 1'b0;
        wait_q <= '0;
      end else if (input_waiting) begin
        wait_q <= wait_q + 1;
      end
      if (stop_due) begin
        tail_q <= 1'b1;
      end else if (input_taken && s_axis_tlast) begin
        tail_q <= 1'b0;
      end
      if (packet_valid) begin
        since_transfer_q <= '0;
      end else if (since_transfer_q != '1) begin
        since_transfer_q <= since_transfer_q + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Stream slave
  // ---------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_ready_after_reset :
  assert property (@(posedge clk) rst_n && was_running_q |-> s_axis_tready);

  // ---------------------------------------------------------------------------
  // Input stop
  // ---------------------------------------------------------------------------
  a_stop_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n) stop == stop_due);

  a_open_packet_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) payload_open == open_q);

  a_no_header_in_stopped_tail :
  assert property (@(posedge clk) disable iff (!rst_n) tail_q |-> !events.packet_in);

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  a_request_after_checked_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_req_valid |-> checked_history[REQUEST_DELAY-1]);

  a_request_needs_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_req_valid |-> header_history[REQUEST_DELAY-1]);

  a_response_timed :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_req_valid |-> ##LOOKUP_LATENCY lookup_rsp_valid);

  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_rsp_valid |-> request_history[LOOKUP_LATENCY-1]);

  // Responses come before the last payload beat, so a good packet always
  // knows its result
  a_result_before_end :
  assert property (@(posedge clk) disable iff (!rst_n) good_framing |-> result_known);

  a_single_release_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {response_dropped, failing_with_count, stale_release, handover_release}
  ));

  a_response_for_open_packet :
  assert property (@(posedge clk) disable iff (!rst_n) response_current |-> payload_open);

  // ---------------------------------------------------------------------------
  // Counts in flight on each copy
  // ---------------------------------------------------------------------------
  // Every counted lookup is given back once: by a release or by the
  // transfer to the bins, whose verdict releases it later. A lookup that is
  // not counted is never given back.
  int flight_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q <= '{0, 0};
    end else begin
      for (int copy = 0; copy < 2; copy++) begin
        flight_q[copy] <= flight_q[copy]
            + int'(lookup_rsp_valid && (lookup_rsp_result == LOOKUP_ACCEPTED)
                   && lookup_rsp_counted && (lookup_rsp_copy == 1'(copy)))
            - int'(lookup_release_valid && (lookup_release_copy == 1'(copy)))
            - int'(packet_valid && packet_counted && (packet_copy == 1'(copy)));
      end
    end
  end

  a_counted_only_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_rsp_valid && lookup_rsp_counted |-> lookup_rsp_result == LOOKUP_ACCEPTED);

  a_flight_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n) flight_q[0] >= 0 && flight_q[1] >= 0);

  a_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) flight_q[0] + flight_q[1] <= 2);

  // ---------------------------------------------------------------------------
  // Packet transfers and classes
  // ---------------------------------------------------------------------------
  a_transfer_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_valid |-> since_transfer_q >= payload_beats);

  // A packet dropped at its hand-over is counted as disabled on the edge at
  // which the next packet may end
  a_one_class_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {events.malformed, events.unmapped, events.seq_error}
  ));

  // ---------------------------------------------------------------------------
  // Restart between the lookup and the hand-over
  // ---------------------------------------------------------------------------
  // A packet whose lookup edge is at or before a restart edge never reaches
  // the bins. The reference follows the packet from its request to the
  // transfer, which comes a fixed number of cycles after its last beat.
  logic                      requested_q;
  logic                      stale_q;
  logic                      stale_now;
  logic                      accepted_q;
  logic [HANDOVER_DELAY-1:0] handover_q;

  assign stale_now = stale_q || (restart && (requested_q || lookup_req_valid));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested_q <= 1'b0;
      stale_q     <= 1'b0;
      accepted_q  <= 1'b0;
      handover_q  <= '0;
    end else begin
      if (header_taken) begin
        requested_q <= 1'b0;
        stale_q     <= 1'b0;
        accepted_q  <= 1'b0;
      end else begin
        requested_q <= requested_q || lookup_req_valid;
        stale_q     <= stale_now;
        if (response_current) begin
          accepted_q <= lookup_rsp_result == LOOKUP_ACCEPTED;
        end
      end
      handover_q[0] <= good_framing && accepted_q && !stale_now;
      for (int stage = 1; stage < HANDOVER_DELAY; stage++) begin
        handover_q[stage] <= handover_q[stage-1] && !restart;
      end
    end
  end

  a_result_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) good_framing |-> result_accepted == accepted_q);

  // At most one disabled count is carried to the next cycle
  a_disabled_carry_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) disabled_demand != 2'd3);

  a_transfer_unless_restarted :
  assert property (@(posedge clk) disable iff (!rst_n) packet_valid == handover_q[HANDOVER_DELAY-1]);

  count_t headers_q;
  count_t closed_q;
  logic   class_event;
  logic   quiet;

  assign class_event = events.malformed || events.unmapped || events.seq_error || events.disabled;
  logic [2:0] class_count;

  assign class_count = 3'(events.malformed) + 3'(events.unmapped) + 3'(events.seq_error)
                     + 3'(events.disabled);
  assign quiet = expect_header && !pipeline_busy && !packet_valid && !events.packet_in
              && !class_event && (header_history == '0) && (request_history == '0)
              && !lookup_req_valid && !lookup_release_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      headers_q <= '0;
      closed_q  <= '0;
    end else begin
      headers_q <= headers_q + count_t'(events.packet_in);
      closed_q  <= closed_q + count_t'(class_count) + count_t'(packet_valid);
    end
  end

  a_closed_within_headers :
  assert property (@(posedge clk) disable iff (!rst_n) closed_q <= headers_q);

  a_outstanding_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) headers_q - closed_q <= 2);

  a_every_packet_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet && !tail_q |-> (headers_q == closed_q) && (flight_q[0] + flight_q[1] == 0));

endmodule
