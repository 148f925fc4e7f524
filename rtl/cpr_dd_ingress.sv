// =============================================================================
// cpr_dd_ingress.sv : input framing, header lookup and channel powers
// =============================================================================

module cpr_dd_ingress
  import cpr_dd_pkg::*;
#(
    // The band is checked by the tables at the lookup, so the ingress only
    // carries the parameter for a uniform unit header
    /* verilator lint_off UNUSEDPARAM */
    parameter int CHANNELS = CHANNELS_FULL
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    input  logic  s_axis_tvalid,
    output logic  s_axis_tready,
    input  beat_t s_axis_tdata,
    input  keep_t s_axis_tkeep,
    input  logic  s_axis_tlast,

    // Only the run, layout, shifts, input stop and enable are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input config_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    restart,

    cpr_dd_lookup_if.ingress lookup,
    cpr_dd_packet_if.ingress packets,

    output events_t events
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int TAG_BITS = 3;
  localparam int CHANNEL_INDEX_BITS = $clog2(PACKET_CHANNELS);
  localparam int LANE_POWER_BITS = SQUARE_BITS;
  localparam int SQUARE_PART_BITS = 2 * SAMPLE_BITS - 1;
  localparam int PAIRS = LANES / 2;
  localparam int PAIR_BITS = LANE_POWER_BITS + 1;
  localparam int BEAT_SUM_BITS = LANE_POWER_BITS + $clog2(LANES);

  typedef logic [BEAT_INDEX_BITS-1:0] beat_index_t;
  typedef logic [CHANNEL_INDEX_BITS-1:0] channel_index_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [INPUT_STOP_BITS-1:0] wait_count_t;
  typedef logic [SQUARE_PART_BITS-1:0] square_t;
  typedef logic [POWER_SUM_BITS-1:0] power_sum_t;

  typedef enum logic [1:0] {
    FRAME_HEADER,
    FRAME_PAYLOAD,
    FRAME_TAIL,
    FRAME_DISCARD
  } frame_state_e;

  // Position of a payload beat in the power pipeline
  typedef struct packed {
    logic           valid;
    logic           first;
    logic           last;
    channel_index_t channel;
  } beat_tag_t;

  // ---------------------------------------------------------------------------
  // Input beat
  // ---------------------------------------------------------------------------
  logic           ready_q;
  frame_state_e   frame_state;
  frame_state_e   frame_state_next;
  beat_index_t    beat_index;
  logic           beat_taken;
  logic           header_taken;
  logic           payload_taken;
  logic           keep_bad;
  logic           index_final;
  log2_t          payload_bits;
  log2_t          channel_shift;
  channel_index_t channel_mask;
  channel_index_t beat_channel;

  // The register is set at the first edge out of reset and nothing lowers it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign s_axis_tready = rst_n && ready_q;

  assign beat_taken = s_axis_tvalid && ready_q;
  assign header_taken = beat_taken && frame_state == FRAME_HEADER;
  assign payload_taken = beat_taken && frame_state == FRAME_PAYLOAD;
  assign keep_bad = s_axis_tkeep != '1;

  assign payload_bits = payload_log2(cfg.size);
  assign index_final = beat_index == beat_index_t'((1 << payload_bits) - 1);
  assign channel_shift = payload_bits - cfg.inputs_log2 - cfg.channels_log2;
  assign channel_mask = channel_index_t'((1 << cfg.channels_log2) - 1);
  assign beat_channel = channel_index_t'(beat_index >> channel_shift) & channel_mask;

  // ---------------------------------------------------------------------------
  // Input stop
  // ---------------------------------------------------------------------------
  wait_count_t wait_count;
  logic        waiting;
  logic        stop;

  assign waiting = frame_state == FRAME_PAYLOAD && ready_q && !s_axis_tvalid;
  assign stop = waiting && (cfg.input_stop != '0)
             && ({1'b0, wait_count} + 1'b1 >= {1'b0, cfg.input_stop});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else if (frame_state != FRAME_PAYLOAD || beat_taken || stop) begin
      wait_count <= '0;
    end else if (waiting && wait_count != '1) begin
      wait_count <= wait_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Header stage and lookup request
  // ---------------------------------------------------------------------------
  // The header is checked from its register in the cycle after it is taken,
  // and the request leaves from a register one cycle later.
  beat_t      stage_data;
  logic       stage_header;
  logic       stage_checked;
  logic       header_ok;
  logic       header_failed;
  logic       request_q;
  map_index_t context_index;
  seq_t       context_seq;
  logic       context_fill;
  tag_t       context_tag;

  cpr_dd_header_check u_header_check (
      .header   (stage_data),
      .version  (cfg.version),
      .size     (size_code_e'(cfg.size)),
      .header_ok(header_ok)
  );

  assign header_failed = stage_header && stage_checked && !header_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_header  <= 1'b0;
      stage_checked <= 1'b0;
      request_q     <= 1'b0;
      context_tag   <= '0;
    end else begin
      stage_header  <= header_taken;
      stage_checked <= cfg.enable && !keep_bad && !s_axis_tlast;
      request_q     <= stage_header && stage_checked && header_ok;
      if (header_taken) begin
        context_tag <= context_tag + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (header_taken) begin
      context_index <= {
        s_axis_tdata[8*HDR_SOURCE_BYTE+:SOURCE_BITS], s_axis_tdata[8*HDR_GROUP_BYTE+:GROUP_BITS]
      };
      context_seq <= {
        header_word(s_axis_tdata, HDR_SEQ_BYTE / 2), header_word(s_axis_tdata, HDR_SEQ_BYTE / 2 + 1)
      };
      context_fill <= s_axis_tdata[8*HDR_FLAGS_BYTE+FLAG_FILL_BIT];
    end
  end

  assign lookup.req_valid = request_q;
  assign lookup.req_index = context_index;
  assign lookup.req_seq   = context_seq;

  // ---------------------------------------------------------------------------
  // Restart after the lookup
  // ---------------------------------------------------------------------------
  // A lookup on the edge of a restart comes before it, so the packet belongs
  // to the old time base and is disabled at its end.
  logic looked_up_q;
  logic stale_q;
  logic stale_now;

  assign stale_now = stale_q || (restart && (looked_up_q || request_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      looked_up_q <= 1'b0;
      stale_q     <= 1'b0;
    end else if (header_taken) begin
      looked_up_q <= 1'b0;
      stale_q     <= 1'b0;
    end else begin
      if (request_q) begin
        looked_up_q <= 1'b1;
      end
      if (stale_now) begin
        stale_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookups in flight
  // ---------------------------------------------------------------------------
  // Each request carries the tag of its header. A response whose packet has
  // ended, or is already malformed, gives an accepted count straight back.
  tag_t [LOOKUP_LATENCY-1:0] flight_tag;
  logic                      response_current;
  logic                      response_accepted;

  always_ff @(posedge clk) begin
    flight_tag <= {flight_tag[LOOKUP_LATENCY-2:0], context_tag};
  end

  assign response_current = lookup.rsp_valid && (flight_tag[LOOKUP_LATENCY-1] == context_tag)
                         && (frame_state == FRAME_PAYLOAD);
  assign response_accepted = lookup.rsp_valid && (lookup.rsp_result == LOOKUP_ACCEPTED);

  // ---------------------------------------------------------------------------
  // Framing and classes
  // ---------------------------------------------------------------------------
  logic                 packet_disabled;
  logic                 packet_fault;
  logic                 beat_fault;
  logic                 packet_failing;
  logic                 packet_end;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 result_known;
  /* verilator lint_on UNUSEDSIGNAL */
  lookup_result_e       result;
  logic                 result_accepted;
  logic           [7:0] result_base;
  logic                 result_copy;
  logic                 result_counted;

  logic                 end_disabled;
  logic                 end_malformed;
  logic                 end_seq_error;
  logic                 end_unmapped;
  logic                 end_good;
  logic                 end_stale;

  // Checks of a payload beat of an enabled packet
  assign beat_fault = keep_bad || (s_axis_tlast && !index_final);
  assign packet_end = payload_taken && (s_axis_tlast || index_final);

  // The enabled packet turns out malformed in this cycle
  assign packet_failing = !packet_disabled && !packet_fault && (header_failed
      || (payload_taken && (beat_fault || (index_final && !s_axis_tlast)))
      || (frame_state == FRAME_PAYLOAD && stop));

  always_comb begin
    end_disabled  = 1'b0;
    end_malformed = 1'b0;
    end_seq_error = 1'b0;
    end_unmapped  = 1'b0;
    end_good      = 1'b0;
    end_stale     = 1'b0;
    case (frame_state)
      FRAME_HEADER: begin
        if (header_taken && s_axis_tlast) begin
          end_disabled  = !cfg.enable;
          end_malformed = cfg.enable;
        end
      end
      FRAME_PAYLOAD: begin
        if (packet_disabled) begin
          end_disabled = (payload_taken && s_axis_tlast) || stop;
        end else if (packet_end || stop) begin
          if (packet_fault || packet_failing) begin
            end_malformed = 1'b1;
          end else if (result == LOOKUP_ACCEPTED && stale_now) begin
            end_stale    = 1'b1;
            end_disabled = 1'b1;
          end else if (result == LOOKUP_ACCEPTED) begin
            end_good = 1'b1;
          end else if (result == LOOKUP_SEQ_ERROR) begin
            end_seq_error = 1'b1;
          end else begin
            end_unmapped = 1'b1;
          end
        end
      end
      FRAME_TAIL: begin
        end_disabled = beat_taken && s_axis_tlast;
      end
      default: ;
    endcase
  end

  always_comb begin
    frame_state_next = frame_state;
    case (frame_state)
      FRAME_HEADER: begin
        if (header_taken && !s_axis_tlast) begin
          frame_state_next = FRAME_PAYLOAD;
        end
      end
      FRAME_PAYLOAD: begin
        if (payload_taken) begin
          if (s_axis_tlast) begin
            frame_state_next = FRAME_HEADER;
          end else if (index_final) begin
            frame_state_next = packet_disabled ? FRAME_TAIL : FRAME_DISCARD;
          end
        end else if (stop) begin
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
      frame_state     <= FRAME_HEADER;
      beat_index      <= '0;
      packet_disabled <= 1'b0;
      packet_fault    <= 1'b0;
    end else begin
      frame_state <= frame_state_next;
      if (header_taken) begin
        beat_index      <= '0;
        packet_disabled <= !cfg.enable;
        packet_fault    <= cfg.enable && keep_bad;
      end else begin
        if (payload_taken) begin
          beat_index <= beat_index + 1'b1;
        end
        if (packet_failing) begin
          packet_fault <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup result of the open packet
  // ---------------------------------------------------------------------------
  logic release_now;
  logic release_copy_now;
  logic finish_copy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_known    <= 1'b0;
      result          <= LOOKUP_UNMAPPED;
      result_accepted <= 1'b0;
    end else if (header_taken) begin
      result_known    <= 1'b0;
      result          <= LOOKUP_UNMAPPED;
      result_accepted <= 1'b0;
    end else if (response_current && !packet_fault && !packet_failing) begin
      result_known    <= 1'b1;
      result          <= lookup.rsp_result;
      result_accepted <= response_accepted;
    end else if (packet_failing || end_good || end_stale) begin
      result_accepted <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (response_current) begin
      result_base    <= lookup.rsp_base;
      result_copy    <= lookup.rsp_copy;
      result_counted <= lookup.rsp_counted;
    end
  end

  // The release sources never meet. Responses come in order, and the first
  // response of the next packet comes after the hand-over of this one.
  logic response_dropped;
  logic failing_release;
  logic stale_release;
  logic handover_release;

  assign response_dropped = response_accepted && lookup.rsp_counted
                         && (!response_current || packet_fault || packet_failing);
  assign failing_release = result_accepted && result_counted && packet_failing;
  assign stale_release = result_accepted && result_counted && end_stale;

  always_comb begin
    release_now      = 1'b0;
    release_copy_now = lookup.rsp_copy;
    if (response_dropped) begin
      release_now = 1'b1;
    end else if (failing_release || stale_release) begin
      release_now      = 1'b1;
      release_copy_now = result_copy;
    end else if (handover_release) begin
      release_now      = 1'b1;
      release_copy_now = finish_copy;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup.release_valid <= 1'b0;
      lookup.release_copy  <= 1'b0;
    end else begin
      lookup.release_valid <= release_now;
      lookup.release_copy  <= release_copy_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // A packet dropped at its hand-over can end on the same edge as a disabled
  // packet of one beat. One count is then carried to the next cycle, which
  // settles before the next hand-over, because the packet between has
  // payload beats and cannot end disabled on each of them.
  logic       handover_stale;
  logic [1:0] disabled_demand;
  logic       disabled_owed_q;

  assign disabled_demand = 2'(end_disabled) + 2'(handover_stale) + 2'(disabled_owed_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      disabled_owed_q <= 1'b0;
    end else begin
      disabled_owed_q <= disabled_demand > 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events           <= '0;
      events.packet_in <= header_taken;
      events.disabled  <= disabled_demand != '0;
      events.malformed <= end_malformed;
      events.seq_error <= end_seq_error;
      events.unmapped  <= end_unmapped;
    end
  end

  // ---------------------------------------------------------------------------
  // Power pipeline
  // ---------------------------------------------------------------------------
  // Squares, lane powers with pair sums, the beat sum, then the channel sum.
  beat_tag_t                                       enter_tag;
  beat_tag_t                                       stage_tag;
  beat_tag_t                                       square_tag;
  beat_tag_t                                       pair_tag;
  beat_tag_t                                       sum_tag;
  square_t    [          LANES-1:0][          1:0] squares;
  logic       [          PAIRS-1:0][PAIR_BITS-1:0] pairs;
  logic       [  BEAT_SUM_BITS-1:0]                beat_sum;
  power_sum_t [PACKET_CHANNELS-1:0]                channel_sum;
  logic                                            sum_ready;

  always_comb begin
    enter_tag.valid   = payload_taken;
    enter_tag.first   = beat_index == '0;
    enter_tag.last    = end_good;
    enter_tag.channel = beat_channel;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_tag.valid  <= 1'b0;
      square_tag.valid <= 1'b0;
      pair_tag.valid   <= 1'b0;
      sum_tag.valid    <= 1'b0;
      stage_tag.last   <= 1'b0;
      square_tag.last  <= 1'b0;
      pair_tag.last    <= 1'b0;
      sum_tag.last     <= 1'b0;
    end else begin
      stage_tag  <= enter_tag;
      square_tag <= stage_tag;
      pair_tag   <= square_tag;
      sum_tag    <= pair_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_taken) begin
      stage_data <= s_axis_tdata;
    end
  end

  // Sixteen squarers, I in part 0 and Q in part 1
  // The square of -2^15 is the largest, 2^30, so 31 product bits hold every
  // square as an unsigned value
  function automatic square_t square(input logic [SAMPLE_BITS-1:0] sample);
    square_t wide;
    wide = {{(SQUARE_PART_BITS - SAMPLE_BITS) {sample[SAMPLE_BITS-1]}}, sample};
    return wide * wide;
  endfunction

  always_ff @(posedge clk) begin
    if (stage_tag.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int part = 0; part < 2; part++) begin
          squares[lane][part] <=
              square(stage_data[2*SAMPLE_BITS*lane+SAMPLE_BITS*part+:SAMPLE_BITS]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (square_tag.valid) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        pairs[pair] <= PAIR_BITS'(squares[2*pair][0]) + PAIR_BITS'(squares[2*pair][1])
                     + PAIR_BITS'(squares[2*pair+1][0]) + PAIR_BITS'(squares[2*pair+1][1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pair_tag.valid) begin
      beat_sum <= BEAT_SUM_BITS'(pairs[0]) + BEAT_SUM_BITS'(pairs[1])
                + BEAT_SUM_BITS'(pairs[2]) + BEAT_SUM_BITS'(pairs[3]);
    end
  end

  // A packet's first payload beat is always channel 0 and restarts every sum
  always_ff @(posedge clk) begin
    if (sum_tag.valid) begin
      for (int channel = 0; channel < PACKET_CHANNELS; channel++) begin
        if (sum_tag.channel == channel_index_t'(channel)) begin
          channel_sum[channel] <= (sum_tag.first ? '0 : channel_sum[channel])
                                + power_sum_t'(beat_sum);
        end else if (sum_tag.first) begin
          channel_sum[channel] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_ready <= 1'b0;
    end else begin
      sum_ready <= sum_tag.valid && sum_tag.last;
    end
  end

  // ---------------------------------------------------------------------------
  // Packet transfer
  // ---------------------------------------------------------------------------
  // The context of a good packet is held from its last beat to its transfer,
  // which is shorter than the gap to the next packet's last beat.
  seq_t                             finish_seq;
  logic                             finish_fill;
  logic       [                7:0] finish_base;
  logic                             finish_counted;
  logic                             finish_stale_q;
  power_sum_t [PACKET_CHANNELS-1:0] shifted;

  always_ff @(posedge clk) begin
    if (end_good) begin
      finish_seq     <= context_seq;
      finish_fill    <= context_fill;
      finish_base    <= result_base;
      finish_copy    <= result_copy;
      finish_counted <= result_counted;
    end
  end

  // A restart between the last beat and the hand-over drops the packet,
  // which the ingress then counts as disabled and releases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_stale_q <= 1'b0;
    end else if (end_good) begin
      finish_stale_q <= 1'b0;
    end else if (restart) begin
      finish_stale_q <= 1'b1;
    end
  end

  assign handover_stale   = sum_ready && (finish_stale_q || restart);
  assign handover_release = handover_stale && finish_counted;

  always_comb begin
    for (int channel = 0; channel < PACKET_CHANNELS; channel++) begin
      shifted[channel] = channel_sum[channel] >> cfg.power_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packets.valid <= 1'b0;
    end else begin
      packets.valid <= sum_ready && !handover_stale;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_ready) begin
      packets.seq  <= finish_seq;
      packets.fill <= finish_fill;
      packets.base <= finish_base;
      packets.copy    <= finish_copy;
      packets.counted <= finish_counted;
      for (int channel = 0; channel < PACKET_CHANNELS; channel++) begin
        packets.saturated[channel] <= shifted[channel][POWER_SUM_BITS-1:POWER_BITS] != '0;
        packets.power[channel] <= (shifted[channel][POWER_SUM_BITS-1:POWER_BITS] != '0)
                                ? '1 : shifted[channel][POWER_BITS-1:0];
      end
    end
  end

endmodule
