// =============================================================================
// cpr_ingress_check.sv : input port protocol and slot ownership checks
// =============================================================================

module cpr_ingress_check
  import cpr_pkg::*;
#(
    parameter int RING_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic  s_axis_tvalid,
    input logic  s_axis_tready,
    input beat_t s_axis_tdata,
    input keep_t s_axis_tkeep,
    input logic  s_axis_tlast,

    input logic    lookup_req_valid,
    input logic    lookup_req_ready,
    input source_t lookup_req_source,
    input group_t  lookup_req_group,
    input seq_t    lookup_req_seq,
    input logic    lookup_rsp_valid,

    input logic        slot_req_valid,
    input stream_t     slot_req_stream,
    input port_t       slot_req_port,
    input user_flags_t slot_req_flags,
    input logic        slot_grant,
    input slot_t       slot_grant_slot,
    input logic        slot_refuse,

    input logic                          admission_done,
    input logic                          admission_routed,
    input logic [$clog2(RING_DEPTH)-1:0] admission_index,
    input logic                          drain_advance,
    input logic [$clog2(RING_DEPTH)-1:0] drain_index,

    input logic        write_valid,
    input logic        write_ready,
    input slot_t       write_slot,
    input beat_index_t write_beat,
    input beat_t       write_data,
    input logic        write_last,
    input logic        write_release_slot,

    input logic           commit_valid,
    input logic           commit_ready,
    input stream_t        commit_stream,
    input seq_t           commit_seq,
    input slot_t          commit_slot,
    input logic           commit_no_slot,
    input logic           commit_rsp_valid,
    input commit_result_e commit_rsp_result,
    input logic           no_slot_event,
    input logic           release_pending,

    input logic fifo_push,
    input logic fifo_pop,
    input logic fifo_full,
    input logic fifo_valid
);

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------
  logic lookup_taken;
  logic grant_taken;
  logic refuse_taken;
  logic no_slot_end;
  logic write_taken;
  logic data_taken;
  logic token_taken;
  logic commit_taken;

  assign lookup_taken = lookup_req_valid && lookup_req_ready;
  assign grant_taken  = slot_req_valid && slot_grant;
  assign refuse_taken = slot_req_valid && slot_refuse;
  assign no_slot_end  = admission_done && admission_routed && !grant_taken;
  assign write_taken  = write_valid && write_ready;
  assign data_taken   = write_taken && !write_release_slot;
  assign token_taken  = write_taken && write_release_slot;
  assign commit_taken = commit_valid && commit_ready;

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  logic                        lookup_outstanding;
  logic                        commit_outstanding;
  slot_t                       commit_outstanding_slot;
  logic                        commit_outstanding_no_slot;
  logic        [         31:0] no_slot_credit;
  logic        [SLOTS_MAX-1:0] owned;
  logic        [SLOTS_MAX-1:0] complete;
  logic        [SLOTS_MAX-1:0] committed;
  beat_index_t                 expected_beat;
  slot_t                       packet_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_outstanding         <= 1'b0;
      commit_outstanding         <= 1'b0;
      commit_outstanding_slot    <= '0;
      commit_outstanding_no_slot <= 1'b0;
      no_slot_credit             <= '0;
      owned                      <= '0;
      complete                   <= '0;
      committed                  <= '0;
      expected_beat              <= '0;
      packet_slot                <= '0;
    end else begin
      if (lookup_taken) begin
        lookup_outstanding <= 1'b1;
      end else if (lookup_rsp_valid) begin
        lookup_outstanding <= 1'b0;
      end

      no_slot_credit <= no_slot_credit + 32'(no_slot_event) - 32'(commit_taken && commit_no_slot);

      if (commit_taken) begin
        commit_outstanding         <= 1'b1;
        commit_outstanding_slot    <= commit_slot;
        commit_outstanding_no_slot <= commit_no_slot;
        if (!commit_no_slot) begin
          committed[commit_slot] <= 1'b1;
        end
      end else if (commit_rsp_valid) begin
        commit_outstanding <= 1'b0;
        if ((commit_rsp_result == COMMIT_HELD) && !commit_outstanding_no_slot) begin
          owned[commit_outstanding_slot]     <= 1'b0;
          complete[commit_outstanding_slot]  <= 1'b0;
          committed[commit_outstanding_slot] <= 1'b0;
        end
      end

      if (grant_taken) begin
        owned[slot_grant_slot] <= 1'b1;
      end

      if (token_taken) begin
        owned[write_slot]     <= 1'b0;
        complete[write_slot]  <= 1'b0;
        committed[write_slot] <= 1'b0;
      end

      if (data_taken) begin
        packet_slot   <= write_slot;
        expected_beat <= write_last ? '0 : write_beat + 1'b1;
        if (write_last) begin
          complete[write_slot] <= 1'b1;
        end
      end else if (token_taken && write_slot == packet_slot) begin
        expected_beat <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !s_axis_tready && !lookup_req_valid && !slot_req_valid && !write_valid &&
               !commit_valid);

  // ---------------------------------------------------------------------------
  // Input stream
  // ---------------------------------------------------------------------------
  a_input_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=>
      s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tkeep
  ) && $stable(
      s_axis_tlast
  ));

  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_push && fifo_full));

  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_pop && !fifo_valid));

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  a_lookup_single :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_req_valid |-> !lookup_outstanding);

  a_lookup_response :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid |-> lookup_outstanding);

  a_lookup_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_req_valid && !lookup_req_ready |=>
      lookup_req_valid && $stable(
      lookup_req_source
  ) && $stable(
      lookup_req_group
  ) && $stable(
      lookup_req_seq
  ));

  // ---------------------------------------------------------------------------
  // Slot request and ownership
  // ---------------------------------------------------------------------------
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_req_valid && !slot_grant && !slot_refuse ##1 slot_req_valid |->
      $stable(
      slot_req_stream
  ) && $stable(
      slot_req_port
  ) && $stable(
      slot_req_flags
  ));

  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant_taken |-> !owned[slot_grant_slot]);

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> owned[write_slot]);

  a_data_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && !write_release_slot |-> !complete[write_slot] && !committed[write_slot]);

  a_token_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_taken |-> !(commit_outstanding && !commit_outstanding_no_slot &&
                      commit_outstanding_slot == write_slot) &&
                    !(commit_valid && !commit_no_slot && commit_slot == write_slot));

  a_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && !write_ready |=>
      write_valid && $stable(
      write_slot
  ) && $stable(
      write_beat
  ) && $stable(
      write_last
  ) && $stable(
      write_release_slot
  ) && (write_release_slot || $stable(
      write_data
  )));

  // ---------------------------------------------------------------------------
  // Refusals
  // ---------------------------------------------------------------------------
  // A refused record is marked until it leaves the drain. It must neither
  // write the buffer nor commit with a slot.
  logic [RING_DEPTH-1:0] refused_record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_record <= '0;
    end else begin
      if (drain_advance) begin
        refused_record[drain_index] <= 1'b0;
      end
      if (refuse_taken) begin
        refused_record[admission_index] <= 1'b1;
      end
    end
  end

  a_refuse_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_refuse |-> slot_req_valid && !slot_grant);

  a_refused_ends :
  assert property (@(posedge clk) disable iff (!rst_n) refuse_taken |-> admission_done);

  a_refused_counted :
  assert property (@(posedge clk) disable iff (!rst_n) refuse_taken |=> no_slot_event);

  // One no slot event for each record that left admission routed and
  // without a grant, so a refused record counts once
  a_no_slot_event :
  assert property (@(posedge clk) disable iff (!rst_n) no_slot_event |-> $past(
      rst_n
  ) && $past(
      no_slot_end
  ));

  a_refused_no_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && !write_release_slot |-> !refused_record[drain_index]);

  a_refused_no_token :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_release_slot && !release_pending |-> !refused_record[drain_index]);

  a_refused_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_advance && refused_record[drain_index] ##1 $rose(
      commit_valid
  ) |-> commit_no_slot);

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_taken |-> write_beat == expected_beat &&
                   (expected_beat == '0 || write_slot == packet_slot));

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  a_commit_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid && !commit_no_slot |-> owned[commit_slot] && complete[commit_slot]);

  // A commit without a slot follows a no slot drop of this input, carries
  // slot 0, is never answered held and leaves no release token behind
  a_no_slot_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_taken && commit_no_slot |-> no_slot_credit != '0);

  a_no_slot_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid && commit_no_slot |-> commit_slot == '0);

  a_no_slot_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_rsp_valid && commit_outstanding_no_slot |-> commit_rsp_result != COMMIT_HELD);

  a_no_slot_no_token :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_rsp_valid && commit_outstanding_no_slot |=> !release_pending);

  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid && !commit_ready |=>
      commit_valid && $stable(
      commit_stream
  ) && $stable(
      commit_seq
  ) && $stable(
      commit_slot
  ) && $stable(
      commit_no_slot
  ));

  a_commit_single :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> !commit_outstanding);

  a_commit_response :
  assert property (@(posedge clk) disable iff (!rst_n) commit_rsp_valid |-> commit_outstanding);

endmodule
