// =============================================================================
// cpr_ingress.sv : input port framing, header checks, admission and commit
// =============================================================================

module cpr_ingress
  import cpr_pkg::*;
#(
    parameter int PORT_INDEX    = 0,
    parameter int NUM_PORTS     = 4,
    parameter int NUM_STREAMS   = 64,
    parameter int PAYLOAD_SHIFT = 0
) (
    input logic    clk,
    input logic    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only size, version and admission bound are used here
    input config_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic  s_axis_tvalid,
    output logic  s_axis_tready,
    input  beat_t s_axis_tdata,
    input  keep_t s_axis_tkeep,
    input  logic  s_axis_tlast,

    cpr_lookup_if.ingress lookup,
    cpr_slot_if.ingress   slot,
    cpr_write_if.ingress  write,
    cpr_commit_if.ingress commit,

    output ingress_events_t events
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int FIFO_DEPTH = 16;
  localparam int RING_DEPTH = 4;
  localparam int RING_BITS = $clog2(RING_DEPTH);
  localparam int AGE_BITS = 17;
  localparam int PARTIALS = 4;
  localparam int PARTIAL_WORDS = HDR_WORDS / PARTIALS;
  localparam int PARTIAL_BITS = 16 + $clog2(PARTIAL_WORDS);
  localparam int TOTAL_BITS = 16 + $clog2(HDR_WORDS);
  localparam int BACKLOG_BITS = 4;

  if (NUM_PORTS < 1 || NUM_PORTS > PORTS_MAX || PORT_INDEX >= NUM_PORTS ||
      NUM_STREAMS < 1 || NUM_STREAMS > STREAMS_MAX) begin : g_bad_size
    $error("cpr_ingress: unsupported size");
  end

  typedef logic [RING_BITS:0] ring_pointer_t;
  typedef logic [RING_BITS-1:0] ring_index_t;
  typedef logic [AGE_BITS-1:0] age_t;

  // Packet record, filled in step by step as the packet moves on
  typedef struct packed {
    age_t        stamp;
    logic        no_payload;
    logic        header_ok;
    source_t     source;
    group_t      group;
    seq_t        seq;
    user_flags_t user_flags;
    logic        routed;
    stream_t     stream;
    port_t       port;
    epoch_t      epoch;
    logic        keep;
    slot_t       slot;
  } packet_t;

  typedef enum logic [1:0] {
    FRAME_HEADER,
    FRAME_PAYLOAD,
    FRAME_DISCARD
  } frame_state_e;

  // End-around carry of a plain sum of header words
  function automatic logic [15:0] ones_fold(input logic [TOTAL_BITS-1:0] total);
    logic [16:0] once;
    once = 17'(total[15:0]) + 17'(total[TOTAL_BITS-1:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  frame_state_e                       frame_state;
  beat_index_t                        payload_index;
  beat_index_t                        payload_final_index;
  logic                               packet_bad;

  logic                               beat_taken;
  logic                               header_taken;
  logic                               payload_taken;
  logic                               keep_bad;
  logic                               payload_final;
  logic                               payload_end;
  logic                               payload_end_bad;
  logic                               input_ready;

  age_t                               cycle_count;

  packet_t                            ring                [RING_DEPTH];
  ring_pointer_t                      alloc_pointer;
  ring_index_t                        alloc_index;
  ring_pointer_t                      fill_pointer;
  ring_pointer_t                      lookup_pointer;
  ring_pointer_t                      slot_pointer;
  ring_pointer_t                      drain_pointer;
  logic                               ring_full;

  logic                               check_valid;
  ring_index_t                        check_entry;
  logic            [PARTIAL_BITS-1:0] check_partial       [  PARTIALS];
  logic                               check_fields_ok;
  source_t                            check_source;
  group_t                             check_group;
  seq_t                               check_seq;
  user_flags_t                        check_user_flags;
  logic            [  TOTAL_BITS-1:0] check_total;
  logic            [            15:0] check_sum;

  ring_index_t                        lookup_index;
  logic                               lookup_pending;
  logic                               lookup_waiting;
  logic                               lookup_skip;
  logic                               lookup_answer;
  logic                               lookup_done;

  ring_index_t                        slot_index;
  logic                               slot_pending;
  ring_pointer_t                      slot_pointer_next;
  age_t                               record_age          [RING_DEPTH];
  logic            [  RING_DEPTH-1:0] record_expired;
  logic                               admission_expired;
  logic                               slot_refused;
  logic                               slot_granted;
  logic                               slot_done;

  ring_index_t                        drain_index;
  logic                               drain_pending;
  logic                               drain_advance;
  logic                               drain_no_slot;
  beat_index_t                        drain_beat;

  logic                               fifo_push;
  logic                               fifo_pop;
  logic                               fifo_valid;
  beat_t                              fifo_data;
  logic                               fifo_end;
  logic                               fifo_bad;
  logic                               fifo_full;

  logic                               write_valid;
  logic                               write_release;
  logic                               write_last;
  slot_t                              write_slot;
  logic                               write_taken;
  logic                               write_stalled;

  logic                               commit_start;
  logic                               commit_valid;
  logic                               commit_waiting;
  logic                               commit_busy;
  stream_t                            commit_stream;
  seq_t                               commit_seq;
  slot_t                              commit_slot;
  epoch_t                             commit_epoch;
  logic                               commit_no_slot;
  logic                               release_pending;
  slot_t                              release_slot_id;

  logic                               header_malformed;
  logic                               framing_malformed;
  logic            [BACKLOG_BITS-1:0] malformed_backlog;
  logic            [BACKLOG_BITS-1:0] malformed_total;
  ingress_events_t                    events_q;

  // ---------------------------------------------------------------------------
  // Input framing
  // ---------------------------------------------------------------------------
  // A header is taken only while a packet record is free. Payload beats need
  // FIFO room, and the rest of an oversized packet is always taken.
  always_comb begin
    case (frame_state)
      FRAME_HEADER:  input_ready = !ring_full;
      FRAME_PAYLOAD: input_ready = !fifo_full;
      default:       input_ready = 1'b1;
    endcase
  end

  assign s_axis_tready   = rst_n && input_ready;
  assign beat_taken      = s_axis_tvalid && s_axis_tready;
  assign header_taken    = beat_taken && frame_state == FRAME_HEADER;
  assign payload_taken   = beat_taken && frame_state == FRAME_PAYLOAD;
  assign keep_bad        = s_axis_tkeep != '1;
  assign payload_final   = payload_index == payload_final_index;
  assign payload_end     = s_axis_tlast || payload_final;
  assign payload_end_bad = packet_bad || keep_bad || (s_axis_tlast != payload_final);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_state         <= FRAME_HEADER;
      payload_index       <= '0;
      payload_final_index <= '0;
      packet_bad          <= 1'b0;
    end else if (beat_taken) begin
      case (frame_state)
        FRAME_HEADER: begin
          payload_index <= '0;
          payload_final_index <= BEAT_INDEX_BITS'((payload_beats(
              cfg.size_code
          ) >> PAYLOAD_SHIFT) - 1);
          packet_bad <= keep_bad;
          if (!s_axis_tlast) begin
            frame_state <= FRAME_PAYLOAD;
          end
        end
        FRAME_PAYLOAD: begin
          payload_index <= payload_index + 1'b1;
          packet_bad    <= packet_bad || keep_bad;
          if (payload_end) begin
            frame_state <= s_axis_tlast ? FRAME_HEADER : FRAME_DISCARD;
          end
        end
        default: begin
          if (s_axis_tlast) begin
            frame_state <= FRAME_HEADER;
          end
        end
      endcase
    end
  end

  assign fifo_push = payload_taken;

  cpr_ingress_fifo #(
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (fifo_push),
      .push_data (s_axis_tdata),
      .push_end  (payload_end),
      .push_bad  (payload_end_bad),
      .pop       (fifo_pop),
      .head_valid(fifo_valid),
      .head_data (fifo_data),
      .head_end  (fifo_end),
      .head_bad  (fifo_bad),
      .full      (fifo_full)
  );

  // ---------------------------------------------------------------------------
  // Header checksum, first adder stage
  // ---------------------------------------------------------------------------
  // The partial sums are plain binary sums. The end-around carry is taken
  // once on the total in the second stage, which gives the same ones'
  // complement sum and keeps the carry folds off the path from the input.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= header_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (header_taken) begin
      for (int part = 0; part < PARTIALS; part++) begin
        check_partial[part] <= PARTIAL_BITS'(header_word(s_axis_tdata, PARTIAL_WORDS * part)) +
            PARTIAL_BITS'(header_word(s_axis_tdata, PARTIAL_WORDS * part + 1)) +
            PARTIAL_BITS'(header_word(s_axis_tdata, PARTIAL_WORDS * part + 2)) +
            PARTIAL_BITS'(header_word(s_axis_tdata, PARTIAL_WORDS * part + 3));
      end
      check_entry <= alloc_index;
      check_fields_ok <= beat_byte(
          s_axis_tdata, HDR_VERSION_BYTE
      ) == cfg.version && beat_byte(
          s_axis_tdata, HDR_SIZE_BYTE
      ) [1:0] == cfg.size_code;
      check_source <= beat_byte(s_axis_tdata, HDR_SOURCE_BYTE) [SOURCE_BITS-1:0];
      check_group <= beat_byte(s_axis_tdata, HDR_GROUP_BYTE) [GROUP_BITS-1:0];
      check_seq <= {
        beat_byte(s_axis_tdata, HDR_SEQ_BYTE),
        beat_byte(s_axis_tdata, HDR_SEQ_BYTE + 1),
        beat_byte(s_axis_tdata, HDR_SEQ_BYTE + 2),
        beat_byte(s_axis_tdata, HDR_SEQ_BYTE + 3)
      };
      check_user_flags <= beat_byte(s_axis_tdata, HDR_FLAGS_BYTE) [7:1];
    end
  end

  // Second adder stage feeds the packet record directly
  assign check_total = TOTAL_BITS'(check_partial[0]) + TOTAL_BITS'(check_partial[1]) +
      TOTAL_BITS'(check_partial[2]) + TOTAL_BITS'(check_partial[3]);
  assign check_sum = ones_fold(check_total);

  // ---------------------------------------------------------------------------
  // Packet records
  // ---------------------------------------------------------------------------
  assign alloc_index = alloc_pointer[RING_BITS-1:0];
  assign ring_full = alloc_pointer == {~drain_pointer[RING_BITS], drain_pointer[RING_BITS-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count    <= '0;
      alloc_pointer  <= '0;
      fill_pointer   <= '0;
      lookup_pointer <= '0;
      slot_pointer   <= '0;
      drain_pointer  <= '0;
    end else begin
      cycle_count <= cycle_count + 1'b1;
      if (header_taken) begin
        alloc_pointer <= alloc_pointer + 1'b1;
      end
      if (check_valid) begin
        fill_pointer <= fill_pointer + 1'b1;
      end
      if (lookup_done) begin
        lookup_pointer <= lookup_pointer + 1'b1;
      end
      slot_pointer <= slot_pointer_next;
      if (drain_advance) begin
        drain_pointer <= drain_pointer + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (header_taken) begin
      ring[alloc_index].stamp      <= cycle_count;
      ring[alloc_index].no_payload <= s_axis_tlast;
    end
    if (check_valid) begin
      ring[check_entry].header_ok  <= check_fields_ok && check_sum == 16'hFFFF;
      ring[check_entry].source     <= check_source;
      ring[check_entry].group      <= check_group;
      ring[check_entry].seq        <= check_seq;
      ring[check_entry].user_flags <= check_user_flags;
    end
    if (lookup_done) begin
      ring[lookup_index].routed <= lookup_answer && lookup.rsp_result == LOOKUP_ROUTED;
      ring[lookup_index].stream <= lookup.rsp_stream;
      ring[lookup_index].port   <= lookup.rsp_port;
      ring[lookup_index].epoch  <= lookup.rsp_epoch;
    end
    if (slot_done) begin
      ring[slot_index].keep <= slot_granted;
      ring[slot_index].slot <= slot.grant_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  assign lookup_index = lookup_pointer[RING_BITS-1:0];
  assign lookup_pending = lookup_pointer != fill_pointer;
  assign lookup_skip = lookup_pending && !ring[lookup_index].header_ok;
  assign lookup_answer = lookup_waiting && lookup.rsp_valid;
  assign lookup_done = lookup_skip || lookup_answer;

  assign lookup.req_valid  = rst_n && lookup_pending && ring[lookup_index].header_ok && !lookup_waiting;
  assign lookup.req_source = ring[lookup_index].source;
  assign lookup.req_group = ring[lookup_index].group;
  assign lookup.req_seq = ring[lookup_index].seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_waiting <= 1'b0;
    end else if (lookup.req_valid && lookup.req_ready) begin
      lookup_waiting <= 1'b1;
    end else if (lookup_answer) begin
      lookup_waiting <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot request and admission bound
  // ---------------------------------------------------------------------------
  // Every record is aged each cycle from its stamp, so the age is right from
  // the cycle a record is first used. The ages do not depend on the grant, so
  // the path through the buffer's arbiter ends at the slot pointer. A request
  // refused at a cap ends its admission as the expired bound does.
  assign slot_index = slot_pointer[RING_BITS-1:0];
  assign slot_pending = slot_pointer != lookup_pointer;
  assign admission_expired = record_expired[slot_index] || slot_refused;
  assign slot_granted = slot.req_valid && slot.grant;
  assign slot_done         = slot_pending && (!ring[slot_index].routed || slot_granted || admission_expired);
  assign slot_pointer_next = slot_pointer + ring_pointer_t'(slot_done);

  assign slot.req_valid = rst_n && slot_pending && ring[slot_index].routed && !record_expired[slot_index];
  assign slot_refused = slot.req_valid && slot.refuse;
  assign slot.req_stream = ring[slot_index].stream;
  assign slot.req_port = ring[slot_index].port;
  assign slot.req_flags = ring[slot_index].user_flags;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < RING_DEPTH; entry++) begin
      record_age[entry] <= cycle_count + 1'b1 - ring[entry].stamp;
    end
  end

  always_comb begin
    for (int entry = 0; entry < RING_DEPTH; entry++) begin
      record_expired[entry] = record_age[entry] >= AGE_BITS'(cfg.admission_bound);
    end
  end

  // ---------------------------------------------------------------------------
  // Drain to the buffer write port
  // ---------------------------------------------------------------------------
  // A release token from a refused commit goes first, but never replaces an
  // entry that is already presented. A packet that turns out malformed sends
  // its token in place of its final beat.
  //
  // A routed packet without a slot is discarded beat by beat, and if it ends
  // correctly it still commits, without a slot, so that its stream can see an
  // overrun. Its final beat waits in the FIFO until the commit path is free.
  assign drain_index   = drain_pointer[RING_BITS-1:0];
  assign drain_pending = drain_pointer != slot_pointer;
  assign drain_no_slot = ring[drain_index].routed && !ring[drain_index].keep;
  assign commit_busy   = commit_valid || commit_waiting || release_pending;

  always_comb begin
    write_valid       = 1'b0;
    write_release     = 1'b0;
    write_last        = 1'b0;
    write_slot        = ring[drain_index].slot;
    fifo_pop          = 1'b0;
    drain_advance     = 1'b0;
    commit_start      = 1'b0;
    framing_malformed = 1'b0;

    if (release_pending && !write_stalled) begin
      write_valid   = 1'b1;
      write_release = 1'b1;
      write_slot    = release_slot_id;
    end else if (drain_pending) begin
      if (ring[drain_index].no_payload) begin
        if (ring[drain_index].keep) begin
          write_valid       = 1'b1;
          write_release     = 1'b1;
          drain_advance     = write.ready;
          framing_malformed = write.ready;
        end else begin
          drain_advance = 1'b1;
        end
      end else if (fifo_valid) begin
        if (drain_no_slot && fifo_end && !fifo_bad) begin
          if (!commit_busy) begin
            fifo_pop      = 1'b1;
            drain_advance = 1'b1;
            commit_start  = 1'b1;
          end
        end else if (!ring[drain_index].keep) begin
          fifo_pop      = 1'b1;
          drain_advance = fifo_end;
        end else if (fifo_end && fifo_bad) begin
          write_valid       = 1'b1;
          write_release     = 1'b1;
          fifo_pop          = write.ready;
          drain_advance     = write.ready;
          framing_malformed = write.ready;
        end else if (fifo_end) begin
          if (!commit_busy) begin
            write_valid   = 1'b1;
            write_last    = 1'b1;
            fifo_pop      = write.ready;
            drain_advance = write.ready;
            commit_start  = write.ready;
          end
        end else begin
          write_valid = 1'b1;
          fifo_pop    = write.ready;
        end
      end
    end
  end

  assign write_taken        = write.valid && write.ready;
  assign write.valid        = rst_n && write_valid;
  assign write.slot         = write_slot;
  assign write.beat         = drain_beat;
  assign write.data         = fifo_data;
  assign write.last         = write_last;
  assign write.release_slot = write_release;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_stalled <= 1'b0;
    end else begin
      write_stalled <= write.valid && !write.ready && !write_release;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_beat <= '0;
    end else if (drain_advance) begin
      drain_beat <= '0;
    end else if (write_taken && !write_release) begin
      drain_beat <= drain_beat + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit to the stream unit
  // ---------------------------------------------------------------------------
  assign commit.valid  = rst_n && commit_valid;
  assign commit.stream = commit_stream;
  assign commit.seq    = commit_seq;
  assign commit.slot   = commit_slot;
  assign commit.epoch  = commit_epoch;
  assign commit.no_slot = commit_no_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid    <= 1'b0;
      commit_waiting  <= 1'b0;
      commit_no_slot  <= 1'b0;
      release_pending <= 1'b0;
    end else begin
      if (commit_start) begin
        commit_valid   <= 1'b1;
        commit_no_slot <= drain_no_slot;
      end else if (commit.valid && commit.ready) begin
        commit_valid   <= 1'b0;
        commit_waiting <= 1'b1;
      end

      if (commit_waiting && commit.rsp_valid) begin
        commit_waiting  <= 1'b0;
        release_pending <= !commit_no_slot && (commit.rsp_result != COMMIT_HELD);
      end else if (release_pending && !write_stalled && write.ready) begin
        release_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_start) begin
      commit_stream <= ring[drain_index].stream;
      commit_seq    <= ring[drain_index].seq;
      commit_slot   <= drain_no_slot ? '0 : ring[drain_index].slot;
      commit_epoch  <= ring[drain_index].epoch;
    end
    if (commit_waiting && commit.rsp_valid) begin
      release_slot_id <= commit_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // A bad header and a framing fault of an older packet can meet in one
  // cycle. The second one waits in a small backlog, which stays below the
  // number of packet records because each packet counts at most once.
  assign header_malformed = lookup_skip;
  assign malformed_total  = malformed_backlog + BACKLOG_BITS'(header_malformed) +
                            BACKLOG_BITS'(framing_malformed);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      malformed_backlog <= '0;
      events_q          <= '0;
    end else begin
      malformed_backlog  <= malformed_total - BACKLOG_BITS'(malformed_total != '0);
      events_q.malformed <= malformed_total != '0;
      events_q.unrouted  <= lookup_answer && lookup.rsp_result == LOOKUP_UNROUTED;
      events_q.seq_error <= lookup_answer && lookup.rsp_result == LOOKUP_SEQ_ERROR;
      events_q.late      <= lookup_answer && lookup.rsp_result == LOOKUP_LATE;
      events_q.duplicate <= lookup_answer && lookup.rsp_result == LOOKUP_DUPLICATE;
      events_q.no_slot   <= slot_pending && ring[slot_index].routed && admission_expired;
    end
  end

  assign events = rst_n ? events_q : '0;

endmodule
