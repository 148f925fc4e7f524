// =============================================================================
// cpr_fdw_ingress.sv : input framing, header lookup and data FIFO
// =============================================================================

module cpr_fdw_ingress
  import cpr_fdw_pkg::*;
#(
    parameter int PAYLOAD_SHIFT = 0
) (
    input logic    clk,
    input logic    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only version, size and layout are used here
    input config_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input input_stop_t input_stop_limit,

    input  logic  s_axis_tvalid,
    output logic  s_axis_tready,
    input  beat_t s_axis_tdata,
    input  keep_t s_axis_tkeep,
    input  logic  s_axis_tlast,

    cpr_fdw_lookup_if.ingress lookup,
    cpr_fdw_beat_if.source    beat,
    cpr_fdw_stream_if.source  data,

    output logic packet_in,
    output logic malformed,
    output logic seq_error,
    output logic unmapped,
    output logic stale,
    output logic input_stop,
    output logic idle
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // The request leaves from stage 1, so the header sits in the last stage in
  // the cycle its response is valid.
  localparam int REQUEST_STAGE = 1;
  localparam int DELAY_STAGES = REQUEST_STAGE + LOOKUP_LATENCY + 1;
  localparam int DECIDE_STAGE = DELAY_STAGES - 1;
  localparam int OCCUPANCY_BITS = $clog2(DATA_FIFO_DEPTH + 1);
  // Every queued header but the newest has its whole payload behind it
  localparam int PACKET_BEATS_MIN = (8 >> PAYLOAD_SHIFT) + 1;
  localparam int EPOCH_FIFO_DEPTH = 1 << $clog2((DATA_FIFO_DEPTH - 1) / PACKET_BEATS_MIN + 1);

  typedef logic [OCCUPANCY_BITS-1:0] occupancy_t;
  typedef logic [$clog2(EPOCH_FIFO_DEPTH+1)-1:0] epoch_count_t;
  typedef struct packed {
    logic  header;
    logic  last;
    beat_t data;
  } entry_t;

  typedef enum logic [2:0] {
    FRAME_HEADER,
    FRAME_PAYLOAD,
    FRAME_PAD,
    FRAME_DISCARD,
    FRAME_STOP_PAD
  } frame_state_e;

  typedef logic [INPUT_STOP_BITS-1:0] wait_count_t;

  // Beat tag, carried alongside the data through the delay line
  typedef struct packed {
    logic        header;
    logic        first;
    logic        last;
    logic        fault;
    logic        header_ok;
    logic        new_antenna;
    beat_index_t antenna_index;
    channel_t    channel;
  } tag_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  frame_state_e                    frame_state;
  frame_state_e                    frame_state_next;
  beat_index_t                     beat_index;
  logic                            packet_fault;
  logic                            input_ready;

  beat_t                           keep_mask;
  beat_t                           masked_data;
  logic                            beat_taken;
  logic                            keep_bad;
  logic                            index_final;
  logic                            beat_fault;
  logic                            pad_push;
  logic                            padding;
  wait_count_t                     wait_count;
  logic                            waiting;
  logic                            stop;

  log2_t                           payload_bits;
  log2_t                           antenna_shift;
  log2_t                           channel_shift;
  beat_index_t                     antenna_mask;
  beat_index_t                     channel_mask;

  logic                            enter_valid;
  beat_t                           enter_data;
  tag_t                            enter_tag;

  logic         [DELAY_STAGES-1:0] stage_valid;
  beat_t                           stage_data            [DELAY_STAGES];
  tag_t                            stage_tag             [DELAY_STAGES];
  logic                            stage0_header_ok;

  tag_t                            decide_tag;
  beat_t                           decide_data;
  logic                            decide_header;
  logic                            decide_answer;
  logic                            decide_accepted;
  logic                            packet_keep;
  logic                            context_copy;
  antenna_t                        context_first_antenna;
  frequency_t                      context_frequency;
  seq_t                            context_seq;

  logic                            fifo_push;
  logic                            fifo_pop;
  logic                            fifo_drop;
  logic                            fifo_valid;
  entry_t                          fifo_entry;
  entry_t                          fifo_head;
  logic                            epoch_pop;
  epoch_t                          epoch_head;
  // Unused here. The bound checker reads the count and the epoch head flag.
  /* verilator lint_off UNUSEDSIGNAL */
  occupancy_t                      fifo_count;
  logic                            epoch_valid;
  epoch_count_t                    epoch_count;
  /* verilator lint_on UNUSEDSIGNAL */
  occupancy_t                      occupancy;

  // ---------------------------------------------------------------------------
  // Input beat
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int index = 0; index < BEAT_BYTES; index++) begin
      keep_mask[8*index+:8] = {8{s_axis_tkeep[index]}};
    end
  end

  assign masked_data = s_axis_tdata & keep_mask;
  assign beat_taken  = s_axis_tvalid && input_ready;
  assign keep_bad    = s_axis_tkeep != '1;

  // ---------------------------------------------------------------------------
  // Antenna and channel of a payload beat
  // ---------------------------------------------------------------------------
  assign payload_bits  = payload_log2(cfg.size) - log2_t'(PAYLOAD_SHIFT);
  assign antenna_shift = payload_bits - cfg.antennas_log2;
  assign channel_shift = antenna_shift - cfg.channels_log2;
  assign antenna_mask  = beat_index_t'((1 << antenna_shift) - 1);
  assign channel_mask  = beat_index_t'((1 << cfg.channels_log2) - 1);
  assign index_final   = beat_index == beat_index_t'((1 << payload_bits) - 1);

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  // A truncated packet is completed with zero beats while tready is low, and
  // the tail of an oversized one is taken without entering the delay line.
  always_comb begin
    beat_fault = 1'b0;
    case (frame_state)
      FRAME_HEADER:  beat_fault = keep_bad || s_axis_tlast;
      FRAME_PAYLOAD: beat_fault = keep_bad || (s_axis_tlast != index_final);
      default:       beat_fault = 1'b0;
    endcase
  end

  assign padding = frame_state == FRAME_PAD || frame_state == FRAME_STOP_PAD;
  assign pad_push = padding && occupancy != occupancy_t'(DATA_FIFO_DEPTH);

  // ---------------------------------------------------------------------------
  // Input stop limit
  // ---------------------------------------------------------------------------
  // Only cycles with tready high count, so a stalled output never stops a
  // packet. The count is kept across a write of the limit.
  assign waiting = frame_state == FRAME_PAYLOAD && input_ready && !s_axis_tvalid;
  assign stop = waiting && (input_stop_limit != '0)
             && (32'(wait_count) + 32'd1 >= 32'(input_stop_limit));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else if (frame_state != FRAME_PAYLOAD || beat_taken || stop) begin
      wait_count <= '0;
    end else if (waiting && wait_count != '1) begin
      wait_count <= wait_count + 1'b1;
    end
  end

  always_comb begin
    frame_state_next = frame_state;
    case (frame_state)
      FRAME_HEADER: begin
        if (beat_taken) begin
          frame_state_next = s_axis_tlast ? FRAME_PAD : FRAME_PAYLOAD;
        end
      end
      FRAME_PAYLOAD: begin
        if (beat_taken) begin
          if (index_final) begin
            frame_state_next = s_axis_tlast ? FRAME_HEADER : FRAME_DISCARD;
          end else if (s_axis_tlast) begin
            frame_state_next = FRAME_PAD;
          end
        end else if (stop) begin
          frame_state_next = FRAME_STOP_PAD;
        end
      end
      FRAME_PAD: begin
        if (pad_push && index_final) begin
          frame_state_next = FRAME_HEADER;
        end
      end
      FRAME_STOP_PAD: begin
        if (pad_push && index_final) begin
          frame_state_next = FRAME_DISCARD;
        end
      end
      default: begin
        if (beat_taken && s_axis_tlast) begin
          frame_state_next = FRAME_HEADER;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_state  <= FRAME_HEADER;
      beat_index   <= '0;
      packet_fault <= 1'b0;
    end else begin
      frame_state <= frame_state_next;
      if (frame_state == FRAME_HEADER && beat_taken) begin
        beat_index   <= '0;
        packet_fault <= beat_fault;
      end else if ((frame_state == FRAME_PAYLOAD && beat_taken) || pad_push) begin
        beat_index   <= beat_index + 1'b1;
        packet_fault <= packet_fault || beat_fault;
      end else if (stop) begin
        packet_fault <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay line entry
  // ---------------------------------------------------------------------------
  assign enter_valid = pad_push ||
      (beat_taken && (frame_state == FRAME_HEADER || frame_state == FRAME_PAYLOAD));
  assign enter_data = pad_push ? '0 : masked_data;

  always_comb begin
    enter_tag = '0;
    enter_tag.header = frame_state == FRAME_HEADER;
    enter_tag.first = frame_state != FRAME_HEADER && beat_index == '0;
    enter_tag.last = frame_state != FRAME_HEADER && index_final;
    enter_tag.fault = (frame_state == FRAME_HEADER) ? beat_fault : packet_fault || beat_fault;
    enter_tag.new_antenna = (beat_index & antenna_mask) == '0;
    enter_tag.antenna_index = beat_index >> antenna_shift;
    enter_tag.channel = channel_t'((beat_index >> channel_shift) & channel_mask);
  end

  // ---------------------------------------------------------------------------
  // Input credit
  // ---------------------------------------------------------------------------
  // Occupancy counts the delay line and the data FIFO together, because the
  // delay line cannot stall. tready is set for the next cycle only when a beat
  // taken then still fits, without crediting this cycle's pop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy   <= '0;
      input_ready <= 1'b0;
    end else begin
      occupancy <= occupancy + occupancy_t'(enter_valid) - occupancy_t'(fifo_pop)
          - occupancy_t'(fifo_drop);
      case (frame_state_next)
        FRAME_PAD:     input_ready <= 1'b0;
        FRAME_DISCARD: input_ready <= 1'b1;
        default: begin
          input_ready <= (frame_state_next != FRAME_STOP_PAD)
                      && (32'(occupancy) + 32'(enter_valid) < DATA_FIFO_DEPTH);
        end
      endcase
    end
  end

  assign s_axis_tready = rst_n && input_ready;

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  cpr_fdw_header_check u_header_check (
      .header   (stage_data[0]),
      .version  (cfg.version),
      .size     (cfg.size),
      .header_ok(stage0_header_ok)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[DELAY_STAGES-2:0], enter_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (enter_valid) begin
      stage_data[0] <= enter_data;
      stage_tag[0]  <= enter_tag;
    end
    if (stage_valid[0]) begin
      stage_data[1]          <= stage_data[0];
      stage_tag[1]           <= stage_tag[0];
      stage_tag[1].header_ok <= stage_tag[0].header && stage0_header_ok;
    end
    for (int stage = 2; stage < DELAY_STAGES; stage++) begin
      if (stage_valid[stage-1]) begin
        stage_data[stage] <= stage_data[stage-1];
        stage_tag[stage]  <= stage_tag[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup request
  // ---------------------------------------------------------------------------
  assign lookup.req_valid = stage_valid[REQUEST_STAGE] && stage_tag[REQUEST_STAGE].header_ok;
  assign lookup.req_source = source_t'(beat_byte(stage_data[REQUEST_STAGE], HDR_SOURCE_BYTE));
  assign lookup.req_group = group_t'(beat_byte(stage_data[REQUEST_STAGE], HDR_GROUP_BYTE));
  assign lookup.req_seq = {
    header_word(stage_data[REQUEST_STAGE], HDR_SEQ_BYTE / 2),
    header_word(stage_data[REQUEST_STAGE], HDR_SEQ_BYTE / 2 + 1)
  };

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  assign decide_tag = stage_tag[DECIDE_STAGE];
  assign decide_data = stage_data[DECIDE_STAGE];
  assign decide_header = stage_valid[DECIDE_STAGE] && decide_tag.header;
  assign decide_answer = decide_header && decide_tag.header_ok && lookup.rsp_valid;
  assign decide_accepted = decide_answer && lookup.rsp_result == LOOKUP_ACCEPTED;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_keep <= 1'b0;
    end else if (decide_header) begin
      packet_keep <= decide_accepted;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_header && decide_accepted) begin
      context_copy <= lookup.rsp_copy;
      context_first_antenna <= lookup.rsp_first_antenna;
      context_frequency <= lookup.rsp_frequency;
      context_seq <= {
        header_word(decide_data, HDR_SEQ_BYTE / 2), header_word(decide_data, HDR_SEQ_BYTE / 2 + 1)
      };
    end
  end

  assign fifo_push = stage_valid[DECIDE_STAGE] && (decide_tag.header ? decide_accepted : packet_keep);
  assign fifo_drop = stage_valid[DECIDE_STAGE] && !fifo_push;

  always_comb begin
    fifo_entry.header = decide_tag.header;
    fifo_entry.last   = decide_tag.last;
    fifo_entry.data   = decide_data;
  end

  // ---------------------------------------------------------------------------
  // Beat descriptor
  // ---------------------------------------------------------------------------
  // beat.valid is taken from registers alone, because the phase unit starts
  // its model read from it in the same cycle.
  assign beat.valid = stage_valid[DECIDE_STAGE] && !decide_tag.header && packet_keep;
  assign beat.first = decide_tag.first;
  assign beat.last = decide_tag.last;
  assign beat.new_antenna = decide_tag.new_antenna;
  assign beat.antenna = context_first_antenna + antenna_t'(decide_tag.antenna_index);
  assign beat.channel = decide_tag.channel;
  assign beat.seq = context_seq;
  assign beat.copy = context_copy;
  assign beat.frequency = context_frequency;

  // ---------------------------------------------------------------------------
  // Data FIFO
  // ---------------------------------------------------------------------------
  cpr_fdw_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(DATA_FIFO_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fifo_push),
      .push_data(fifo_entry),
      .pop      (fifo_pop),
      .pop_valid(fifo_valid),
      .pop_data (fifo_head),
      .count    (fifo_count)
  );

  // The epoch of each queued header waits in a short FIFO of its own
  cpr_fdw_fifo #(
      .WIDTH(EPOCH_BITS),
      .DEPTH(EPOCH_FIFO_DEPTH)
  ) u_epoch_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fifo_push && decide_tag.header),
      .push_data(lookup.rsp_epoch),
      .pop      (epoch_pop),
      .pop_valid(epoch_valid),
      .pop_data (epoch_head),
      .count    (epoch_count)
  );

  assign fifo_pop = fifo_valid && data.ready;
  assign epoch_pop = fifo_pop && fifo_head.header;

  assign data.valid = fifo_valid;
  assign data.header = fifo_head.header;
  assign data.last = fifo_head.last;
  assign data.data = fifo_head.data;
  assign data.epoch = epoch_head;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_in <= 1'b0;
      malformed <= 1'b0;
      seq_error <= 1'b0;
      unmapped  <= 1'b0;
      stale     <= 1'b0;
    end else begin
      packet_in <= stage_valid[0] && stage_tag[0].header;
      malformed <= (decide_header && !decide_tag.header_ok) ||
          (fifo_push && decide_tag.last && decide_tag.fault);
      seq_error <= decide_answer && lookup.rsp_result == LOOKUP_SEQ_ERROR;
      unmapped <= decide_answer && lookup.rsp_result == LOOKUP_UNMAPPED;
      stale <= decide_answer && lookup.rsp_result == LOOKUP_STALE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_stop <= 1'b0;
    end else begin
      input_stop <= stop;
    end
  end

  assign idle = frame_state == FRAME_HEADER && occupancy == '0;

endmodule
