// =============================================================================
// cpr_fdw_formal.sv : epoch, stream and progress proofs of the engine
// =============================================================================

`ifndef EPOCH_CHECKS
`define EPOCH_CHECKS 1'b1
`endif
`ifndef STREAM_CHECKS
`define STREAM_CHECKS 1'b1
`endif
`ifndef PROGRESS_CHECKS
`define PROGRESS_CHECKS 1'b0
`endif

module cpr_fdw_formal
  import cpr_fdw_pkg::*;
#(
    parameter int MAP_DEPTH     = 16,
    parameter int MODEL_DEPTH   = 4,
    parameter int PAYLOAD_SHIFT = 2
) (
    input logic clk,
    input logic rst_n,

    // Input stream
    input logic       in_valid,
    input logic       in_last,
    input logic [7:0] in_seq,
    input logic       header_good,

    // Output ready
    input logic out_ready,

    // Commit commands
    input logic       command_start,
    input logic       command_rebase_in,
    input logic [7:0] command_seq_in,

    // Input stop limit, free in every cycle
    input logic [3:0] stop_limit_in,

    // Settings, constant over the run
    input logic       layout_antennas,
    input logic       layout_channels,
    input logic [1:0] lag_in,
    input logic [3:0] jump_in,
    input logic [2:0] idle_in,
    input logic       map_valid_in    [2],
    input antenna_t   map_first_in    [2]
);

  localparam int P = (1 << (payload_log2(SIZE_256) - log2_t'(PAYLOAD_SHIFT)));
  localparam int PACKETS = 4;
  localparam int MODEL_ADDRESS_BITS = $clog2(MODEL_DEPTH);

  // Header beat in to header beat out, taken at an idle engine with the output
  // always ready, not counting the cycles in which the input holds back the
  // first payload beat. The header leaves with its first payload beat, so this
  // is the 24 cycles of the full engine less the 9 that the short weight path
  // saves (5 cycles from descriptor to weight FIFO output instead of 14).
  localparam int HEADER_BOUND = 15;
  // Stop to last beat out: the first pad beat enters in the cycle of the
  // input stop event, and the header bound and P beats follow it
  localparam int STOP_BOUND = HEADER_BOUND + P;
  // tready low in a row while a packet is completed, Interface Specification
  // section 3.2
  localparam int READY_LOW_BOUND = P + 2;
  // Swap after the last packet of the old copy has left flight
  localparam int SWAP_BOUND = 2;
  // Copy-back after the swap with no entry written, 16 + 2 Dm + (P + 1) Da
  localparam int COPY_BOUND = 16;

  // Commit states of cpr_fdw_tables_commit, in declaration order
  localparam logic [1:0] STATE_ARMED = 2'd1;
  localparam logic [1:0] STATE_RETIRING = 2'd2;
  localparam logic [1:0] STATE_COPYING = 2'd3;

  typedef logic [$clog2(PACKETS+1)-1:0] packet_index_t;
  typedef logic [7:0] beat_id_t;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic  s_axis_tvalid;
  logic  s_axis_tready;
  beat_t s_axis_tdata;
  logic  s_axis_tlast;
  logic  m_axis_tvalid;
  logic  m_axis_tready;
  beat_t m_axis_tdata;
  keep_t m_axis_tkeep;
  logic  m_axis_tlast;
  logic  pready;
  logic  pslverr;
  logic  irq;
  logic [31:0] prdata;

  cpr_fdw_top #(
      .MAP_DEPTH    (MAP_DEPTH),
      .MODEL_DEPTH  (MODEL_DEPTH),
      .PAYLOAD_SHIFT(PAYLOAD_SHIFT)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep ('1),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        ('0),
      .pwdata       ('0),
      .pstrb        ('0),
      .pprot        ('0),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // One reset at the start, constant settings
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  logic checks_on;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign checks_on = started && rst_n;

  always_comb begin
    assume (rst_n == started);
    assume (!(layout_antennas && layout_channels));
    assume (jump_in != '0);
  end

  always_ff @(posedge clk) begin
    if (started) begin
      assume (layout_antennas == $past(layout_antennas));
      assume (layout_channels == $past(layout_channels));
      assume (lag_in == $past(lag_in));
      assume (jump_in == $past(jump_in));
      assume (idle_in == $past(idle_in));
      for (int copy = 0; copy < 2; copy++) begin
        assume (map_valid_in[copy] == $past(map_valid_in[copy]));
        assume (map_first_in[copy] == $past(map_first_in[copy]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cut nets, held to these signals
  // ---------------------------------------------------------------------------
  // The proof script cuts the nets below. The configuration and the input
  // stop limit replace the control unit's registers, the commands and table
  // accesses its APB side, the map and model reads the table RAMs, and the
  // clear index ends the clear one cycle after reset. The limit may change in
  // any cycle, as a write of INPUT_STOP may land at any edge.
  config_t      formal_cfg;
  logic         formal_command_valid;
  logic         formal_command_rebase;
  seq_t         formal_command_seq;
  logic         formal_access_valid;
  map_entry_t   formal_map_data  [2];
  model_entry_t formal_model_data[2];
  map_index_t   formal_clear_index;
  logic         formal_header_ok;
  input_stop_t  formal_input_stop_limit;

  always_comb begin
    assume (dut.cfg == formal_cfg);
    assume (dut.table_bus.command_valid == formal_command_valid);
    assume (dut.table_bus.command_rebase == formal_command_rebase);
    assume (dut.u_ctrl.commit_seq_q == formal_command_seq);
    assume (dut.table_bus.access_valid == formal_access_valid);
    assume (dut.u_tables.u_store.clear_index_q == formal_clear_index);
    assume (dut.u_ingress.u_header_check.header_ok == formal_header_ok);
    assume (dut.input_stop_limit == formal_input_stop_limit);
    for (int copy = 0; copy < 2; copy++) begin
      assume (dut.u_tables.u_store.map_data[copy] == formal_map_data[copy]);
      assume (dut.u_tables.u_store.model_data[copy] == formal_model_data[copy]);
    end
  end

  always_comb begin
    formal_cfg               = '0;
    formal_cfg.size          = SIZE_256;
    formal_cfg.antennas_log2 = log2_t'(layout_antennas);
    formal_cfg.channels_log2 = log2_t'(layout_channels);
    formal_cfg.lag           = LAG_BITS'(lag_in);
    formal_cfg.jump          = JUMP_BITS'(jump_in);
    formal_cfg.idle          = IDLE_BITS'(idle_in);
  end

  assign formal_command_valid    = rst_n && command_start;
  assign formal_command_rebase   = command_rebase_in;
  assign formal_command_seq      = seq_t'(command_seq_in);
  assign formal_access_valid     = 1'b0;
  assign formal_clear_index      = map_index_t'(MAP_DEPTH - 1);
  assign formal_header_ok        = header_good;
  assign formal_input_stop_limit = input_stop_t'(stop_limit_in);

  // Model reads return the copy and the RAM address that they read
  logic [MODEL_ADDRESS_BITS-1:0] model_read_address[2];

  for (genvar copy = 0; copy < 2; copy++) begin : g_table
    always_ff @(posedge clk) begin
      if (dut.u_tables.u_store.g_copy[copy].model_enable
          && !dut.u_tables.u_store.g_copy[copy].model_write) begin
        model_read_address[copy] <= dut.u_tables.u_store.g_copy[copy].model_address;
      end
    end

    always_comb begin
      formal_map_data[copy]               = '0;
      formal_map_data[copy].valid         = map_valid_in[copy];
      formal_map_data[copy].first_antenna = map_first_in[copy];
      formal_model_data[copy]             = '0;
      formal_model_data[copy].gain        = gain_t'({1'(copy), model_read_address[copy]})
                                          | (gain_t'(1) << (GAIN_BITS - 1));
    end
  end

  // ---------------------------------------------------------------------------
  // Input stream
  // ---------------------------------------------------------------------------
  // Byte 0 of every beat holds its number, counted from 1, and byte 7 of a
  // header holds the sequence. A beat is held until taken.
  logic     in_header_q;
  beat_id_t in_count_q;
  logic     in_taken;
  logic     header_taken;
  logic     payload_taken;

  assign s_axis_tvalid = in_valid;
  assign s_axis_tlast  = in_last;

  always_comb begin
    s_axis_tdata        = '0;
    s_axis_tdata[7:0]   = in_count_q;
    s_axis_tdata[63:56] = in_header_q ? in_seq : 8'd0;
  end

  assign in_taken      = s_axis_tvalid && s_axis_tready;
  assign header_taken  = in_taken && in_header_q;
  assign payload_taken = in_taken && !in_header_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_header_q <= 1'b1;
      in_count_q  <= 8'd1;
    end else if (in_taken) begin
      in_header_q <= in_last;
      in_count_q  <= in_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (checks_on && $past(checks_on) && $past(s_axis_tvalid && !s_axis_tready)) begin
      assume (s_axis_tvalid);
      assume (in_last == $past(in_last));
      assume (in_seq == $past(in_seq));
    end
  end

  // ---------------------------------------------------------------------------
  // Input stop
  // ---------------------------------------------------------------------------
  // A packet is open from its header without tlast to its tlast or payload
  // beat P - 1. Its wait count restarts at every beat taken and counts cycles
  // with tvalid low and tready high, and the packet is stopped at the end of
  // the waiting cycle in which the count reaches the limit.
  logic       open_q;
  logic [7:0] open_beat_q;
  logic [7:0] wait_q;
  logic       waiting;
  logic       stop_due;

  assign waiting  = open_q && s_axis_tready && !s_axis_tvalid;
  assign stop_due = waiting && (formal_input_stop_limit != '0)
                 && (wait_q + 8'd1 >= 8'(formal_input_stop_limit));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      open_beat_q <= '0;
      wait_q      <= '0;
    end else if (in_taken) begin
      wait_q <= '0;
      if (in_header_q) begin
        open_q      <= !in_last;
        open_beat_q <= '0;
      end else if (open_q) begin
        open_q      <= !in_last && (open_beat_q != 8'(P - 1));
        open_beat_q <= open_beat_q + 1'b1;
      end
    end else if (stop_due) begin
      open_q <= 1'b0;
      wait_q <= '0;
    end else if (waiting) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Packet records
  // ---------------------------------------------------------------------------
  // Packets are numbered in header order. Lookups and answers come in the
  // order of the headers that pass the header check.
  packet_index_t packets_q;
  beat_id_t      header_id_q   [PACKETS];
  logic [7:0]    seq_q         [PACKETS];
  logic [7:0]    payload_q     [PACKETS];
  logic          ended_q       [PACKETS];
  logic          checked_q     [PACKETS];
  logic          good_q        [PACKETS];
  logic          decided_q     [PACKETS];
  logic          accepted_q    [PACKETS];
  epoch_t        epoch_q       [PACKETS];
  logic          copy_q        [PACKETS];
  antenna_t      first_q       [PACKETS];
  logic [2:0]    reads_left_q  [PACKETS];
  logic          counted_q     [PACKETS];
  logic          described_q   [PACKETS];
  packet_index_t describing_q;

  always_comb begin
    assume (!(header_taken && packets_q == packet_index_t'(PACKETS)));
  end

  // The header check sees a header one cycle after it is taken
  logic          header_check_q;
  packet_index_t header_check_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_check_q <= 1'b0;
    end else begin
      header_check_q       <= header_taken;
      header_check_index_q <= packets_q;
    end
  end

  function automatic packet_index_t next_good(input packet_index_t from,
                                              input logic [PACKETS-1:0] mask);
    next_good = packet_index_t'(PACKETS);
    for (int index = PACKETS - 1; index >= 0; index--) begin
      if (index >= int'(from) && mask[index]) begin
        next_good = packet_index_t'(index);
      end
    end
  endfunction

  logic [PACKETS-1:0] good_mask;
  logic [PACKETS-1:0] accepted_mask;
  logic [PACKETS-1:0] reading_mask;
  logic [PACKETS-1:0] open_mask;

  always_comb begin
    for (int index = 0; index < PACKETS; index++) begin
      good_mask[index]     = checked_q[index] && good_q[index];
      accepted_mask[index] = decided_q[index] && accepted_q[index];
      reading_mask[index]  = accepted_mask[index] && (reads_left_q[index] != '0);
      open_mask[index]     = !(decided_q[index] && !accepted_q[index]);
    end
  end

  // ---------------------------------------------------------------------------
  // Commit state of the tables
  // ---------------------------------------------------------------------------
  logic   pending;
  logic   copying;
  logic   active;
  epoch_t epoch;
  seq_t   boundary;

  assign pending  = (dut.u_tables.u_commit.state_q == STATE_ARMED)
                 || (dut.u_tables.u_commit.state_q == STATE_RETIRING);
  assign copying  = dut.u_tables.u_commit.state_q == STATE_COPYING;
  assign active   = dut.u_tables.u_commit.active_q;
  assign epoch    = dut.u_tables.u_commit.epoch_q;
  assign boundary = dut.u_tables.u_commit.boundary_q;

  // The copy that holds epoch e: the active one at E, the shadow at E + 1
  // while a commit is armed or retiring
  function automatic logic holds_epoch(input logic copy, input epoch_t wanted);
    holds_epoch = ((copy == active) && (wanted == epoch))
               || ((copy != active) && pending && (wanted == epoch + 1'b1));
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup, answer and model read order
  // ---------------------------------------------------------------------------
  packet_index_t lookup_next_q;
  packet_index_t answer_next_q;
  packet_index_t read_next_q;
  packet_index_t lookup_index;
  packet_index_t answer_index;
  packet_index_t read_index;
  logic          lookup_valid;
  seq_t          lookup_seq;
  logic          lookup_shadow;
  epoch_t        lookup_epoch;
  logic          lookup_copy;
  logic          answer_valid;
  lookup_result_e answer_result;
  logic          read_valid;
  logic [2:0]    antennas;

  assign lookup_valid  = dut.lookup_bus.req_valid;
  assign lookup_seq    = dut.lookup_bus.req_seq;
  assign answer_valid  = dut.lookup_bus.rsp_valid;
  assign answer_result = dut.lookup_bus.rsp_result;
  assign read_valid    = dut.model_bus.read_valid;
  assign antennas      = 3'(1) << layout_antennas;

  assign lookup_index  = next_good(lookup_next_q, good_mask);
  assign answer_index  = next_good(answer_next_q, good_mask);
  assign read_index    = next_good(read_next_q, reading_mask);

  // Copy and epoch of a lookup by the Interface Specification, section 7.2
  assign lookup_shadow = pending && (seq_diff(lookup_seq, boundary) >= 0);
  assign lookup_epoch  = epoch + epoch_t'(lookup_shadow);
  assign lookup_copy   = active ^ lookup_shadow;

  // Payload beat of a packet at the output and the antenna it belongs to
  function automatic antenna_t beat_antenna(input packet_index_t index, input logic [7:0] beat);
    logic [7:0] antenna_index;
    antenna_index = beat >> ((payload_log2(SIZE_256) - log2_t'(PAYLOAD_SHIFT)) - log2_t'(
        layout_antennas));
    beat_antenna = first_q[index] + antenna_t'(antenna_index);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packets_q     <= '0;
      lookup_next_q <= '0;
      answer_next_q <= '0;
      read_next_q   <= '0;
      for (int index = 0; index < PACKETS; index++) begin
        checked_q[index]    <= 1'b0;
        decided_q[index]    <= 1'b0;
        ended_q[index]      <= 1'b0;
        counted_q[index]    <= 1'b0;
        described_q[index]  <= 1'b0;
        reads_left_q[index] <= '0;
        payload_q[index]    <= '0;
      end
    end else begin
      if (header_taken) begin
        header_id_q[packets_q] <= in_count_q;
        seq_q[packets_q]       <= in_seq;
        ended_q[packets_q]     <= in_last;
        packets_q              <= packets_q + 1'b1;
      end
      if (payload_taken && packets_q != '0 && !ended_q[packets_q-1]) begin
        if (payload_q[packets_q-1] < 8'(P)) begin
          payload_q[packets_q-1] <= payload_q[packets_q-1] + 1'b1;
        end
        if (in_last) begin
          ended_q[packets_q-1] <= 1'b1;
        end
      end
      // The tail of a stopped packet is discarded
      if (stop_due && packets_q != '0) begin
        ended_q[packets_q-1] <= 1'b1;
      end
      if (header_check_q) begin
        checked_q[header_check_index_q] <= 1'b1;
        good_q[header_check_index_q]    <= header_good;
        if (!header_good) begin
          decided_q[header_check_index_q]  <= 1'b1;
          accepted_q[header_check_index_q] <= 1'b0;
        end
      end
      if (lookup_valid) begin
        lookup_next_q              <= lookup_index + 1'b1;
        epoch_q[lookup_index]      <= lookup_epoch;
        copy_q[lookup_index]       <= lookup_copy;
        counted_q[lookup_index]    <= !dut.u_tables.u_commit.lookup_seq_error
                                   && !dut.u_tables.u_commit.lookup_stale;
      end
      if (answer_valid) begin
        answer_next_q                <= answer_index + 1'b1;
        decided_q[answer_index]      <= 1'b1;
        accepted_q[answer_index]     <= answer_result == LOOKUP_ACCEPTED;
        first_q[answer_index]        <= dut.lookup_bus.rsp_first_antenna;
        reads_left_q[answer_index]   <= (answer_result == LOOKUP_ACCEPTED) ? antennas : '0;
      end
      // Descriptors of a packet run before the next answer
      if (answer_valid && answer_result == LOOKUP_ACCEPTED) begin
        describing_q <= answer_index;
      end
      if (dut.beat_bus.valid && dut.beat_bus.last) begin
        described_q[describing_q] <= 1'b1;
      end
      if (read_valid) begin
        read_next_q <= read_index;
        reads_left_q[read_index] <= reads_left_q[read_index] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output stream
  // ---------------------------------------------------------------------------
  packet_index_t out_next_q;
  packet_index_t out_index;
  logic          out_header_q;
  logic [7:0]    out_beat_q;
  packet_index_t out_packet_q;
  logic          out_taken;
  beat_id_t      out_id;
  epoch_t        out_epoch;
  logic [7:0]    out_seq;
  logic          out_flag;
  logic [15:0]   out_tag;
  beat_id_t      expected_id;
  antenna_t      out_antenna;

  assign m_axis_tready = out_ready;
  assign out_taken     = m_axis_tvalid && m_axis_tready;
  assign out_index     = next_good(out_next_q, open_mask);
  assign out_id        = m_axis_tdata[7:0];
  assign out_seq       = m_axis_tdata[63:56];
  assign out_flag      = m_axis_tdata[8*HDR_ENGINE_FLAGS_BYTE+FLAG_WEIGHTED_BIT];
  assign out_epoch     = {m_axis_tdata[8*HDR_WEIGHT_EPOCH_BYTE+:8],
                          m_axis_tdata[8*(HDR_WEIGHT_EPOCH_BYTE+1)+:8]};
  assign out_tag       = m_axis_tdata[31:16];
  assign out_antenna   = beat_antenna(out_packet_q, out_beat_q);
  assign expected_id   = (out_beat_q < payload_q[out_packet_q])
                       ? header_id_q[out_packet_q] + 8'd1 + out_beat_q
                       : 8'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_next_q   <= '0;
      out_header_q <= 1'b1;
      out_beat_q   <= '0;
      out_packet_q <= '0;
    end else if (out_taken) begin
      out_header_q <= m_axis_tlast;
      if (out_header_q) begin
        out_packet_q <= out_index;
        out_next_q   <= out_index + 1'b1;
        out_beat_q   <= '0;
      end else begin
        out_beat_q <= out_beat_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drop events
  // ---------------------------------------------------------------------------
  logic [3:0] headers_in_q;
  logic [3:0] packets_out_q;
  logic [3:0] drops_q;
  logic [3:0] failed_q;
  logic [3:0] drops_now;

  assign drops_now = 4'(dut.seq_error) + 4'(dut.unmapped) + 4'(dut.stale);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      headers_in_q     <= '0;
      packets_out_q    <= '0;
      drops_q          <= '0;
      failed_q         <= '0;
    end else begin
      headers_in_q  <= headers_in_q + 4'(header_taken);
      packets_out_q <= packets_out_q + 4'(out_taken && m_axis_tlast);
      drops_q       <= drops_q + drops_now;
      failed_q      <= failed_q + 4'(header_check_q && !header_good);
    end
  end

`ifndef REACH
  // ===========================================================================
  // Epoch atomicity and the swap
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (checks_on && `EPOCH_CHECKS) begin
      // Every answer carries the copy and epoch of its lookup
      if (answer_valid && answer_index != packet_index_t'(PACKETS)) begin
        if (answer_result == LOOKUP_ACCEPTED) begin
          assert (dut.lookup_bus.rsp_epoch == epoch_q[answer_index]);
          assert (dut.lookup_bus.rsp_copy == copy_q[answer_index]);
          assert (dut.lookup_bus.rsp_first_antenna == map_first_in[copy_q[answer_index]]);
        end
      end

      // Every model read is made from the copy that holds the packet's epoch
      if (read_valid) begin
        assert (read_index != packet_index_t'(PACKETS));
        assert (dut.model_bus.read_copy == copy_q[read_index]);
        assert (holds_epoch(copy_q[read_index], epoch_q[read_index]));
        assert (dut.model_bus.read_antenna == first_q[read_index]
                + antenna_t'(antennas - reads_left_q[read_index]));
      end

      // The swap never leaves a packet of the old copy with a read to make
      if (dut.u_tables.u_commit.swap) begin
        for (int index = 0; index < PACKETS; index++) begin
          assert (!(reading_mask[index] && copy_q[index] == active));
        end
        assert (!(lookup_valid && !dut.u_tables.u_commit.lookup_seq_error
                  && !dut.u_tables.u_commit.lookup_stale && (lookup_copy == active)));
      end

      // E and the active copy change together, by one, at a swap only
      if (started && $past(rst_n)) begin
        assert ((epoch != $past(epoch)) == (active != $past(active)));
        if (epoch != $past(epoch)) begin
          assert (epoch == $past(epoch) + 1'b1);
          assert ($past(dut.u_tables.u_commit.state_q)
                  == STATE_RETIRING);
        end
      end

      // Output headers carry the epoch, payload beats the packet's copy and
      // antenna
      if (out_taken && out_header_q && out_index != packet_index_t'(PACKETS)) begin
        assert (out_epoch == epoch_q[out_index]);
        assert (out_flag);
      end
      if (out_taken && !out_header_q) begin
        assert (out_tag[GAIN_BITS-1]);
        assert (out_tag[MODEL_ADDRESS_BITS] == copy_q[out_packet_q]);
        assert (out_tag[MODEL_ADDRESS_BITS-1:0] == out_antenna[MODEL_ADDRESS_BITS-1:0]);
      end
    end
  end
`endif

`ifndef REACH
  // ===========================================================================
  // Conservation, order and framing
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (checks_on && `STREAM_CHECKS) begin
      // Lookups and answers follow the headers that pass the check
      if (lookup_valid) begin
        assert (lookup_index != packet_index_t'(PACKETS));
        assert (lookup_seq == seq_t'(seq_q[lookup_index]));
      end
      if (answer_valid) begin
        assert (answer_index != packet_index_t'(PACKETS));
      end

      // Each answer that drops is counted once, under its result
      if (started && $past(rst_n)) begin
        assert (dut.seq_error == ($past(answer_valid) && $past(answer_result) == LOOKUP_SEQ_ERROR));
        assert (dut.unmapped == ($past(answer_valid) && $past(answer_result) == LOOKUP_UNMAPPED));
        assert (dut.stale == ($past(answer_valid) && $past(answer_result) == LOOKUP_STALE));
      end

      // Output beats: the next accepted packet in header order, its own
      // beats in order, pad beats as zero, P payload beats, tlast on the last
      if (out_taken && out_header_q) begin
        assert (out_index != packet_index_t'(PACKETS));
        assert (decided_q[out_index] && accepted_q[out_index]);
        assert (out_id == header_id_q[out_index]);
        assert (out_seq == seq_q[out_index]);
        assert (!m_axis_tlast);
      end
      if (out_taken && !out_header_q) begin
        assert (out_beat_q < 8'(P));
        assert (m_axis_tlast == (out_beat_q == 8'(P - 1)));
        assert ((out_beat_q < payload_q[out_packet_q]) || ended_q[out_packet_q]);
        assert (out_id == expected_id);
      end
      if (m_axis_tvalid) begin
        assert (m_axis_tkeep == '1);
      end

      // Headers in equal packets out, drops and packets still inside
      assert (packets_out_q + drops_q <= headers_in_q);

      // Between packets an idle engine holds none, stopped ones included
      if (dut.engine_idle && in_header_q && !header_check_q) begin
        assert (headers_in_q == packets_out_q + drops_q + drops_now + failed_q);
      end

      // The input stop event follows exactly the stops of the rule above
      if (started && $past(rst_n)) begin
        assert (dut.input_stop == $past(stop_due));
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Progress with the output ready
  // ---------------------------------------------------------------------------
  logic [5:0] header_age_q     [PACKETS];
  logic [5:0] header_age       [PACKETS];
  logic       first_in_q       [PACKETS];
  logic       first_in         [PACKETS];
  logic       idle_start_q     [PACKETS];
  logic [5:0] stop_age_q       [PACKETS];
  logic       left_q           [PACKETS];
  logic [3:0] ready_low_q;
  logic [5:0] swap_wait_q;
  logic [5:0] copy_wait_q;
  logic       old_reading;
  logic       old_flight;

  // The tables hold a packet in flight from a lookup that counts until the
  // descriptor of its last payload beat, which can come after its last model
  // read. The record of an unmapped one ends at its answer, one cycle after
  // the tables take it back, which only delays the wait below.
  always_comb begin
    old_reading = 1'b0;
    old_flight  = 1'b0;
    for (int index = 0; index < PACKETS; index++) begin
      if (reading_mask[index] && copy_q[index] == active) begin
        old_reading = 1'b1;
      end
      if (counted_q[index] && (!decided_q[index] || (accepted_q[index] && !described_q[index]))
          && copy_q[index] == active) begin
        old_flight = 1'b1;
      end
    end
  end

  // A header's age counts the cycles from its first payload beat in, taken or
  // padded. A header with tlast is padded from the next cycle, and a stopped
  // packet from the cycle of its input stop event.
  always_comb begin
    for (int index = 0; index < PACKETS; index++) begin
      first_in[index] = first_in_q[index]
                     || (payload_taken && packet_index_t'(index + 1) == packets_q);
      header_age[index] = header_age_q[index] + 6'(first_in[index] && header_age_q[index] != '1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_wait_q <= '0;
      copy_wait_q <= '0;
      ready_low_q <= '0;
      for (int index = 0; index < PACKETS; index++) begin
        header_age_q[index] <= '0;
        first_in_q[index]   <= 1'b0;
        idle_start_q[index] <= 1'b0;
        stop_age_q[index]   <= '0;
        left_q[index]       <= 1'b0;
      end
    end else begin
      for (int index = 0; index < PACKETS; index++) begin
        if (header_taken && packet_index_t'(index) == packets_q) begin
          header_age_q[index] <= '0;
          first_in_q[index]   <= in_last;
          idle_start_q[index] <= dut.engine_idle;
        end else begin
          header_age_q[index] <= header_age[index];
          first_in_q[index]   <= first_in[index]
                              || (stop_due && packet_index_t'(index + 1) == packets_q);
        end
        if (stop_due && packet_index_t'(index + 1) == packets_q) begin
          stop_age_q[index] <= 6'd1;
        end else if (stop_age_q[index] != '0 && stop_age_q[index] != '1) begin
          stop_age_q[index] <= stop_age_q[index] + 1'b1;
        end
        if (out_taken && !out_header_q && m_axis_tlast && out_packet_q == packet_index_t'(index)) begin
          left_q[index] <= 1'b1;
        end
      end
      if (!s_axis_tready && ready_low_q != '1) begin
        ready_low_q <= ready_low_q + 1'b1;
      end else if (s_axis_tready) begin
        ready_low_q <= '0;
      end
      if (dut.u_tables.u_commit.state_q == STATE_RETIRING
          && !old_flight && swap_wait_q != '1) begin
        swap_wait_q <= swap_wait_q + 1'b1;
      end else begin
        swap_wait_q <= '0;
      end
      if (copying && copy_wait_q != '1) begin
        copy_wait_q <= copy_wait_q + 1'b1;
      end else begin
        copy_wait_q <= '0;
      end
    end
  end

`ifndef REACH
  always_ff @(posedge clk) begin
    if (checks_on && `PROGRESS_CHECKS) begin
      // An accepted packet that found the engine idle sends its header within
      // the bound
      for (int index = 0; index < PACKETS; index++) begin
        if (idle_start_q[index] && header_age[index] > 6'(HEADER_BOUND)) begin
          assert (!open_mask[index] || (out_next_q > packet_index_t'(index)));
        end
      end

      // A stopped packet is completed and leaves
      for (int index = 0; index < PACKETS; index++) begin
        if (stop_age_q[index] > 6'(STOP_BOUND)) begin
          assert (!open_mask[index] || left_q[index]);
        end
      end
      assert (ready_low_q <= 4'(READY_LOW_BOUND));

      // An armed commit retires at the lookup that meets the lag
      if (started && $past(rst_n)
          && $past(dut.u_tables.u_commit.state_q) == STATE_ARMED
          && $past(lookup_valid) && !$past(dut.u_tables.u_commit.lookup_seq_error)
          && $past(seq_diff(lookup_seq, boundary)) >= signed'(SEQ_BITS'(lag_in))
          && !$past(formal_command_valid && !dut.table_bus.command_refused)) begin
        assert (dut.u_tables.u_commit.state_q == STATE_RETIRING);
      end

      // The swap follows the last old-copy read, and the copy-back the swap
      assert (swap_wait_q <= 6'(SWAP_BOUND));
      assert (copy_wait_q <= 6'(COPY_BOUND));
    end
  end
`endif

  always_comb begin
    if (`PROGRESS_CHECKS) begin
      assume (out_ready);
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  // A reach task asserts that its event never happens, and the bounded engine
  // finds the first cycle at which it does.
  //   1  a retirement while a packet of the old copy has reads to make, and
  //      the swap after that packet's last read
  //   2  a packet stalled at the input across a retirement and the swap,
  //      whose later model read takes the new active copy
  //   3  the second accepted packet leaves after a dropped one
  //   4  the commit done after a swap
  //   5  a payload beat at the output of a packet that had reads to make at
  //      a retirement
  //   6  a header that found the engine idle leaves at the latency bound
  //   7  a stopped packet's last beat leaves at the stop bound
  //   8  the swap of a commit that was pending while a packet of the old
  //      copy was stopped
  logic [8:1] reach;
  logic [PACKETS-1:0] spanned_q;
  logic       retire_with_old_q;
  logic       stalled_retire_q;
  logic       dropped_seen_q;
  logic       stopped_old_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_with_old_q <= 1'b0;
      stalled_retire_q  <= 1'b0;
      dropped_seen_q    <= 1'b0;
      stopped_old_q     <= 1'b0;
      spanned_q         <= '0;
    end else begin
      if (dut.u_tables.u_commit.retire) begin
        spanned_q <= spanned_q | reading_mask;
      end
      if (dut.u_tables.u_commit.retire && old_reading) begin
        retire_with_old_q <= 1'b1;
      end
      if (dut.u_tables.u_commit.swap && packets_q != '0 && !ended_q[packets_q-1]
          && reading_mask[packets_q-1]) begin
        stalled_retire_q <= 1'b1;
      end
      if (header_check_q && !header_good) begin
        dropped_seen_q <= 1'b1;
      end
      if (stop_due && pending && packets_q != '0 && accepted_mask[packets_q-1]
          && copy_q[packets_q-1] == active) begin
        stopped_old_q <= 1'b1;
      end
      if (answer_valid && answer_result != LOOKUP_ACCEPTED) begin
        dropped_seen_q <= 1'b1;
      end
    end
  end

  always_comb begin
    reach[1] = retire_with_old_q && dut.u_tables.u_commit.swap;
    reach[2] = stalled_retire_q && read_valid && (dut.model_bus.read_copy == active)
            && (read_index == packets_q - 1'b1) && ended_q[packets_q-1];
    reach[3] = dropped_seen_q && out_taken && m_axis_tlast && (out_packet_q != '0);
    reach[4] = dut.table_bus.commit_done;
    reach[5] = out_taken && !out_header_q && spanned_q[out_packet_q];
    reach[6] = out_taken && out_header_q && (out_index != packet_index_t'(PACKETS))
            && idle_start_q[out_index] && (header_age[out_index] == 6'(HEADER_BOUND));
    reach[8] = stopped_old_q && dut.u_tables.u_commit.swap;
    reach[7] = out_taken && m_axis_tlast && (stop_age_q[out_packet_q] == 6'(STOP_BOUND));
  end

`ifdef REACH
  always_ff @(posedge clk) begin
    if (checks_on) begin
      assert (!reach[`REACH]);
    end
  end
`endif

endmodule
