// =============================================================================
// cpr_core_formal.sv : slot, order and drop proofs of the whole core
// =============================================================================

// The proof script selects the property groups of a task
`ifndef SLOT_CHECKS
`define SLOT_CHECKS 1'b1
`endif
`ifndef ORDER_CHECKS
`define ORDER_CHECKS 1'b1
`endif
`ifndef DROP_CHECKS
`define DROP_CHECKS 1'b1
`endif
`ifndef FILL_CHECKS
`define FILL_CHECKS 1'b1
`endif

module cpr_core_formal
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS   = 2,
    parameter int NUM_STREAMS = 4,
    parameter int WINDOW      = 4,
    parameter int NUM_SLOTS   = 8,
    parameter int PAYLOAD_SHIFT = 2
) (
    input logic clk,
    input logic rst_n,

    input logic       in_valid   [NUM_PORTS],
    input logic       in_last    [NUM_PORTS],
    input logic       in_keep_bad[NUM_PORTS],
    input logic [1:0] in_group   [NUM_PORTS],
    input seq_t       in_seq     [NUM_PORTS],
    input logic       in_tag     [NUM_PORTS],
    input logic       out_ready  [NUM_PORTS],

    input logic        apb_start,
    input logic [ 1:0] apb_target,
    input logic [ 1:0] apb_entry,
    input logic        apb_entry_valid,
    input logic        apb_entry_port,
    input logic [31:0] apb_boundary,
    input logic        apb_flush,
    input logic [ 2:0] apb_flush_stream,

    input logic [1:0] pick_stream,
    input logic [3:0] route_port,

    input logic [1:0] in_lag,
    input logic [1:0] in_timeout,
    input logic [1:0] in_jump,
    input logic [5:0] in_admit,
    input logic [3:0] in_stream_cap,
    input logic [3:0] in_output_cap,
    input logic [1:0] in_enable,
    input seq_t       in_fill_seq
);

  localparam int SLOT_INDEX_BITS = $clog2(NUM_SLOTS);
  localparam int STREAM_INDEX_BITS = $clog2(NUM_STREAMS);

  typedef logic [SLOT_INDEX_BITS-1:0] slot_index_t;
  typedef logic [STREAM_INDEX_BITS-1:0] stream_index_t;

  typedef struct packed {
    logic [1:0] due_lag;
    logic [1:0] timeout;
    logic [1:0] jump_limit;
    logic [5:0] admission_bound;
    logic [1:0] watched;
    logic [3:0] ports;
  } choice_t;

  // The picked packet carries this user flag value, every other one zero
  localparam user_flags_t TAG_FLAGS = 7'h01;

  // A well-formed packet is a header and the payload beats of 256 bytes,
  // shortened by PAYLOAD_SHIFT
  localparam int LAST_BEAT = 8 >> PAYLOAD_SHIFT;

  // APB targets
  localparam logic [1:0] TARGET_ENTRY = 2'd0;
  localparam logic [1:0] TARGET_BOUNDARY = 2'd1;
  localparam logic [1:0] TARGET_COMMAND = 2'd2;

  // ---------------------------------------------------------------------------
  // Start and reset
  // ---------------------------------------------------------------------------
  logic start = 1'b1;

  always_ff @(posedge clk) begin
    start <= 1'b0;
  end

  always_comb begin
    if (start) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Core under proof
  // ---------------------------------------------------------------------------
  logic                      s_axis_tvalid[NUM_PORTS];
  logic                      s_axis_tready[NUM_PORTS];
  beat_t                     s_axis_tdata [NUM_PORTS];
  keep_t                     s_axis_tkeep [NUM_PORTS];
  logic                      s_axis_tlast [NUM_PORTS];
  logic                      m_axis_tvalid[NUM_PORTS];
  logic                      m_axis_tready[NUM_PORTS];
  beat_t                     m_axis_tdata [NUM_PORTS];
  keep_t                     m_axis_tkeep [NUM_PORTS];
  logic                      m_axis_tlast [NUM_PORTS];

  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic  [APB_ADDR_BITS-1:0] paddr;
  logic  [             31:0] pwdata;
  logic                      pready;
  logic  [             31:0] prdata;
  logic                      pslverr;
  logic                      irq;

  cpr_core #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS),
      .WINDOW     (WINDOW),
      .NUM_SLOTS    (NUM_SLOTS),
      .PAYLOAD_SHIFT(PAYLOAD_SHIFT)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (4'hF),
      .pprot        (3'd0),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Free constants
  // ---------------------------------------------------------------------------
  // Lag, timeout, jump limit, admission bound, the watched stream and the
  // output of each stream are chosen in the reset cycle and then held.
  choice_t choice_now;
  choice_t choice_held;
  choice_t choice;

  assign choice_now = '{
          due_lag: in_lag,
          timeout: in_timeout,
          jump_limit: in_jump,
          admission_bound: in_admit,
          watched: pick_stream,
          ports: route_port
      };

  always_ff @(posedge clk) begin
    choice_held <= choice;
  end

  assign choice = start ? choice_now : choice_held;

  always_comb begin
    assume (in_lag != '0);
    assume (in_timeout inside {2'd1, 2'd2});
    assume (in_jump != '0 && in_jump <= in_lag);
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // The proof script drives the cfg struct of the core from formal_cfg in
  // place of the registers. Caps and output enables change at will.
  (* keep *) config_t formal_cfg;

  always_comb begin
    formal_cfg                 = '0;
    formal_cfg.size_code       = SIZE_256;
    formal_cfg.version         = CFG_VERSION_RESET;
    formal_cfg.tick_prescaler  = 16'd2;
    formal_cfg.due_lag         = 5'(choice.due_lag);
    formal_cfg.timeout         = 10'(choice.timeout);
    formal_cfg.jump_limit      = 5'(choice.jump_limit);
    formal_cfg.admission_bound = 16'(choice.admission_bound);
    formal_cfg.stream_cap      = (SLOT_BITS + 1)'(in_stream_cap);
    formal_cfg.output_cap      = (SLOT_BITS + 1)'(in_output_cap);
    formal_cfg.stall_limit     = CFG_STALL_RESET;
    formal_cfg.output_enable   = PORTS_MAX'(in_enable);
  end

  // ---------------------------------------------------------------------------
  // Table written before the start
  // ---------------------------------------------------------------------------
  // The proof script drives the route records and the read data of both
  // table copies from here. Entry e (source 0, group e) names stream e and
  // its chosen output in both copies, so every stream is attached from reset
  // with NE = 0 and no commit is needed before the first routed packet.
  // Table writes still run through the remap but change no route.
  (* keep *) route_t formal_records[NUM_STREAMS];
  (* keep *) logic [31:0] formal_table_data[2];
  table_index_t table_read_address[2];

  function automatic table_entry_t fixed_entry(input table_index_t index, input logic [3:0] ports);
    table_entry_t entry;
    entry = '0;
    if (index < table_index_t'(NUM_STREAMS)) begin
      entry.valid  = 1'b1;
      entry.stream = stream_t'(index);
      entry.port   = port_t'(ports[index[1:0]]);
      entry.dest   = node_t'(index) + 16'h0100;
    end
    return entry;
  endfunction

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_record
    assign formal_records[stream] = '{
            attached: 1'b1,
            source: '0,
            group: group_t'(stream),
            port: port_t'(choice.ports[stream]),
            dest: node_t'(stream) + 16'h0100
        };
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_table
    always_ff @(posedge clk) begin
      if (u_core.u_remap.ram_enable[copy] && !u_core.u_remap.ram_write[copy]) begin
        table_read_address[copy] <= u_core.u_remap.ram_address[copy];
      end
    end

    assign formal_table_data[copy] = 32'(fixed_entry(table_read_address[copy], choice.ports));
  end

  // ---------------------------------------------------------------------------
  // Short table clear
  // ---------------------------------------------------------------------------
  // The clear index is a cut point held at the last index, so the clear ends
  // one cycle after reset. The table read data above does not depend on it.
  always_comb begin
    assume (u_core.u_remap.clear_index_q == table_index_t'(TABLE_ENTRIES - 1));
  end

  // ---------------------------------------------------------------------------
  // Packet sources
  // ---------------------------------------------------------------------------
  // A header beat is the first after reset or after a tlast. Payload is
  // zero, the source field zero and the group one of the four table words.
  // The checksum field is zero, because the ingress checksum sum is a cut
  // point. Each input may send one faulty packet (bad checksum, partial
  // tkeep, or tlast away from the last payload beat). Every other packet is
  // well formed.
  logic       at_header [NUM_PORTS];
  logic [3:0] beat_count[NUM_PORTS];
  logic       fault_used[NUM_PORTS];
  logic       fault_now [NUM_PORTS];
  logic       truncated [NUM_PORTS];
  logic       tag_used;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_source
    header_t header;
    beat_t   header_beat;
    logic    taken;
    logic    framing_fault;
    logic    sum_fault;

    always_comb begin
      header            = '0;
      header.version    = CFG_VERSION_RESET;
      header.group      = group_t'(in_group[port]);
      header.size_code  = SIZE_256;
      header.seq        = in_seq[port];
      header.user_flags = in_tag[port] ? TAG_FLAGS : '0;
      header.checksum   = '0;
      header_beat       = header_pack(header);
    end

    assign s_axis_tvalid[port] = in_valid[port];
    assign s_axis_tdata[port] = at_header[port] ? header_beat : '0;
    assign s_axis_tkeep[port] = in_keep_bad[port] ? keep_t'('1) >> 1 : keep_t'('1);
    assign s_axis_tlast[port] = in_last[port];

    assign taken = s_axis_tvalid[port] && s_axis_tready[port];
    assign framing_fault = taken && (in_keep_bad[port]
        || in_last[port] != (beat_count[port] == 4'(LAST_BEAT)));
    assign sum_fault     = u_core.g_port[port].u_ingress.check_valid
        && u_core.g_port[port].u_ingress.check_sum != 16'hFFFF;
    assign fault_now[port] = framing_fault || sum_fault;
    assign truncated[port] = taken && in_last[port] && beat_count[port] != '0
        && beat_count[port] < 4'(LAST_BEAT);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        at_header[port]  <= 1'b1;
        beat_count[port] <= '0;
        fault_used[port] <= 1'b0;
      end else begin
        if (taken) begin
          at_header[port] <= s_axis_tlast[port];
          beat_count[port] <= s_axis_tlast[port] ? '0
              : (beat_count[port] == '1 ? beat_count[port] : beat_count[port] + 1'b1);
        end
        if (fault_now[port]) begin
          fault_used[port] <= 1'b1;
        end
      end
    end

    always_comb begin
      if (fault_used[port]) begin
        assume (!fault_now[port]);
      end
    end

    // Only one header, of the watched stream, carries the tag
    always_comb begin
      if (in_tag[port]) begin
        assume (at_header[port] && in_valid[port] && s_axis_tready[port]);
        assume (in_group[port] == choice.watched);
        assume (!tag_used);
      end
    end
  end

  always_comb begin
    assume (!(in_tag[0] && in_tag[1]));
  end

  // Sequences and boundaries lie within eight of zero, on both sides of the
  // 2^32 wrap
  function automatic logic near_zero(input seq_t seq);
    return seq[SEQ_BITS-1:3] == '0 || seq[SEQ_BITS-1:3] == '1;
  endfunction

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_seq
    always_comb begin
      assume (near_zero(in_seq[port]));
    end
  end

  always_comb begin
    assume (near_zero(apb_boundary));
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  // Writes only: shadow entries 0 to 3, BOUNDARY and COMMAND (commit, or
  // flush of stream 0 to 7).
  logic access_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      psel         <= 1'b0;
      access_phase <= 1'b0;
    end else if (!psel) begin
      if (apb_start) begin
        psel <= 1'b1;
        case (apb_target)
          TARGET_ENTRY: begin
            paddr  <= REG_SHADOW_BASE + APB_ADDR_BITS'({apb_entry, 2'b00});
            pwdata <= {apb_entry_valid, 1'b0, 6'(apb_entry), 6'd0, 2'(apb_entry_port), 16'd0};
          end
          TARGET_BOUNDARY: begin
            paddr  <= REG_BOUNDARY;
            pwdata <= apb_boundary;
          end
          default: begin
            paddr  <= REG_COMMAND;
            pwdata <= apb_flush ? (32'(apb_flush_stream) << CMD_STREAM_LSB) | 32'h2 : 32'h1;
          end
        endcase
      end
    end else if (!access_phase) begin
      access_phase <= 1'b1;
    end else if (pready) begin
      psel         <= 1'b0;
      access_phase <= 1'b0;
    end
  end

  assign penable = access_phase;
  assign pwrite  = 1'b1;

  // ---------------------------------------------------------------------------
  // Output header decode
  // ---------------------------------------------------------------------------
  logic    out_at_header[NUM_PORTS];
  logic    out_header   [NUM_PORTS];
  header_t out_fields   [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_sink
    assign m_axis_tready[port] = out_ready[port];
    assign out_fields[port]    = header_unpack(m_axis_tdata[port]);
    assign out_header[port]    = m_axis_tvalid[port] && m_axis_tready[port] && out_at_header[port];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_at_header[port] <= 1'b1;
      end else if (m_axis_tvalid[port] && m_axis_tready[port]) begin
        out_at_header[port] <= m_axis_tlast[port];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Order monitors of the watched stream
  // ---------------------------------------------------------------------------
  // Release answers of the watched stream carry NE, which starts at zero and
  // moves by one. Output headers carry the next sequence after the last one
  // sent. While the output of the stream is disabled its releases are
  // discarded, and a release picked in a disabled cycle is discarded even
  // when its answer comes after the output is enabled again, so once the
  // output has been disabled a header may skip forward but never back.
  logic                watch_port;
  logic                watch_enabled;
  logic                watch_out;
  logic                watch_fill;
  seq_t                watch_seq;
  logic                watch_wrong_port;
  seq_t                order_next;
  logic                order_gap;
  logic                order_ok;
  logic          [1:0] watch_count;
  logic          [1:0] header_count        [NUM_PORTS];
  stream_index_t       request_stream_q    [NUM_PORTS];
  logic                watch_release;
  seq_t                watch_release_seq;
  logic                watch_release_twice;
  logic                watch_release_port;
  seq_t                release_next;

  assign watch_port    = choice.ports[choice.watched];
  assign watch_enabled = formal_cfg.output_enable[watch_port];

  always_comb begin
    watch_out        = 1'b0;
    watch_fill       = 1'b0;
    watch_seq        = '0;
    watch_wrong_port = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (out_header[port] && out_fields[port].source == '0
          && out_fields[port].group == group_t'(choice.watched)) begin
        watch_out  = 1'b1;
        watch_fill = out_fields[port].fill;
        watch_seq  = out_fields[port].seq;
        if (1'(port) != watch_port) begin
          watch_wrong_port = 1'b1;
        end
      end
    end
  end

  assign order_ok = (order_gap || !watch_enabled) ? !seq_before(
      watch_seq, order_next
  ) : watch_seq == order_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_next  <= '0;
      order_gap   <= 1'b0;
      watch_count <= '0;
    end else if (watch_out) begin
      order_next  <= watch_seq + 1'b1;
      order_gap   <= order_gap || !watch_enabled;
      watch_count <= (watch_count == '1) ? watch_count : watch_count + 1'b1;
    end else if (!watch_enabled) begin
      order_gap <= 1'b1;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_count
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        header_count[port] <= '0;
      end else if (out_header[port] && header_count[port] != '1) begin
        header_count[port] <= header_count[port] + 1'b1;
      end
    end
  end

  // Headers as the egress writes them to its output FIFO, ahead of the
  // output by the packets in that FIFO
  logic    staged_header[NUM_PORTS];
  header_t staged_fields[NUM_PORTS];
  logic    watch_staged;
  seq_t    watch_staged_seq;
  seq_t    staged_next;
  logic    staged_gap;
  logic    staged_ok;
  logic    staged_seen;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_staged
    assign staged_header[port] = u_core.g_port[port].u_egress.header_write;
    assign staged_fields[port] = header_unpack(u_core.g_port[port].u_egress.header_write_data);
  end

  always_comb begin
    watch_staged     = 1'b0;
    watch_staged_seq = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (staged_header[port] && staged_fields[port].source == '0
          && staged_fields[port].group == group_t'(choice.watched)) begin
        watch_staged     = 1'b1;
        watch_staged_seq = staged_fields[port].seq;
      end
    end
  end

  assign staged_ok = (staged_gap || !watch_enabled) ? !seq_before(
      watch_staged_seq, staged_next
  ) : watch_staged_seq == staged_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_next <= '0;
      staged_gap  <= 1'b0;
      staged_seen <= 1'b0;
    end else if (watch_staged) begin
      staged_next <= watch_staged_seq + 1'b1;
      staged_gap  <= staged_gap || !watch_enabled;
      staged_seen <= 1'b1;
    end else if (!watch_enabled) begin
      staged_gap <= 1'b1;
    end
  end

  // One release request is outstanding per output
  logic release_valid[NUM_PORTS];
  seq_t release_seq  [NUM_PORTS];
  logic commit_late  [NUM_PORTS];
  logic lookup_late  [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_answer
    assign release_valid[port] = u_core.release_bus[port].rsp_valid;
    assign release_seq[port] = u_core.release_bus[port].rsp_seq;
    assign commit_late[port]   = u_core.commit_bus[port].rsp_valid
        && u_core.commit_bus[port].rsp_result == COMMIT_LATE;
    assign lookup_late[port]   = u_core.lookup_bus[port].rsp_valid
        && u_core.lookup_bus[port].rsp_result == LOOKUP_LATE;
  end

  always_comb begin
    watch_release       = 1'b0;
    watch_release_seq   = '0;
    watch_release_twice = 1'b0;
    watch_release_port  = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (release_valid[port] && request_stream_q[port] == choice.watched) begin
        watch_release_twice = watch_release;
        watch_release       = 1'b1;
        watch_release_seq   = release_seq[port];
        watch_release_port  = 1'(port);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_next <= '0;
    end else if (watch_release) begin
      release_next <= watch_release_seq + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Commits and releases in flight
  // ---------------------------------------------------------------------------
  // One commit and one release are outstanding per port, answered in order.
  logic          commit_fire    [NUM_PORTS];
  logic          commit_owned   [NUM_PORTS];
  logic          commit_slotted [NUM_PORTS];
  logic          commit_no_slot_q[NUM_PORTS];
  slot_index_t   commit_slot_q  [NUM_PORTS];
  stream_index_t commit_stream_q[NUM_PORTS];
  logic          commit_answer  [NUM_PORTS];
  logic          commit_held    [NUM_PORTS];
  logic          request_fire   [NUM_PORTS];
  logic          release_real   [NUM_PORTS];
  slot_index_t   release_slot   [NUM_PORTS];
  logic          slot_grant     [NUM_PORTS];
  slot_index_t   slot_granted   [NUM_PORTS];
  user_flags_t   slot_flags     [NUM_PORTS];
  logic          write_fire     [NUM_PORTS];
  logic          write_token    [NUM_PORTS];
  slot_index_t   write_slot     [NUM_PORTS];
  slot_index_t   commit_slot    [NUM_PORTS];
  logic          read_fire      [NUM_PORTS];
  slot_index_t   read_slot      [NUM_PORTS];
  logic          free_fire      [NUM_PORTS];
  slot_index_t   free_slot      [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_flight
    assign commit_fire[port] = u_core.commit_bus[port].valid && u_core.commit_bus[port].ready;
    assign commit_answer[port] = u_core.commit_bus[port].rsp_valid;
    assign commit_owned[port] = commit_answer[port] && !commit_no_slot_q[port];
    assign commit_slotted[port] = commit_fire[port] && !u_core.commit_bus[port].no_slot;
    assign commit_held[port] = u_core.commit_bus[port].rsp_result == COMMIT_HELD;
    assign request_fire[port]  = u_core.release_bus[port].req_valid
        && u_core.release_bus[port].req_ready;
    assign release_real[port]  = u_core.release_bus[port].rsp_valid
        && !u_core.release_bus[port].rsp_fill;
    assign release_slot[port] = slot_index_t'(u_core.release_bus[port].rsp_slot);
    assign slot_grant[port] = u_core.slot_bus[port].grant;
    assign slot_granted[port] = slot_index_t'(u_core.slot_bus[port].grant_slot);
    assign slot_flags[port] = u_core.slot_bus[port].req_flags;
    assign write_fire[port] = u_core.write_bus[port].valid && u_core.write_bus[port].ready;
    assign write_token[port] = u_core.write_bus[port].release_slot;
    assign write_slot[port] = slot_index_t'(u_core.write_bus[port].slot);
    assign commit_slot[port] = slot_index_t'(u_core.commit_bus[port].slot);
    assign read_fire[port] = u_core.read_bus[port].req_valid && u_core.read_bus[port].req_ready;
    assign read_slot[port] = slot_index_t'(u_core.read_bus[port].req_slot);
    assign free_fire[port] = u_core.read_bus[port].free_valid && u_core.read_bus[port].free_ready;
    assign free_slot[port] = slot_index_t'(u_core.read_bus[port].free_slot);

    always_ff @(posedge clk) begin
      if (commit_fire[port]) begin
        commit_slot_q[port]    <= slot_index_t'(u_core.commit_bus[port].slot);
        commit_stream_q[port]  <= stream_index_t'(u_core.commit_bus[port].stream);
        commit_no_slot_q[port] <= u_core.commit_bus[port].no_slot;
      end
      if (request_fire[port]) begin
        request_stream_q[port] <= stream_index_t'(u_core.release_bus[port].req_stream);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot states
  // ---------------------------------------------------------------------------
  // Each slot is free, being written by an input, held by a stream or being
  // read by an output. A free asked of a slot being written or read is kept
  // until the free list takes the slot back.
  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_WRITTEN,
    SLOT_HELD,
    SLOT_READ
  } slot_state_e;

  slot_state_e   slot_state   [NUM_SLOTS];
  logic          slot_token   [NUM_SLOTS];
  logic          slot_lap     [NUM_SLOTS];
  logic          slot_read    [NUM_SLOTS];
  logic          slot_regrant [NUM_SLOTS];
  logic          slot_asked   [NUM_SLOTS];
  logic          slot_unit    [NUM_SLOTS];
  stream_index_t slot_stream  [NUM_SLOTS];

  logic          grant_any;
  logic          grant_port;
  slot_index_t   grant_slot;
  logic          return_valid;
  slot_index_t   return_slot;

  always_comb begin
    grant_any  = 1'b0;
    grant_port = 1'b0;
    grant_slot = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (slot_grant[port]) begin
        grant_any  = 1'b1;
        grant_port = 1'(port);
        grant_slot = slot_granted[port];
      end
    end
  end

  assign return_valid = u_core.u_buffer.u_freelist.return_valid;
  assign return_slot  = u_core.u_buffer.u_freelist.return_slot;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic granted;
    logic beat_written;
    logic token;
    logic committed;
    logic answered;
    logic released;
    logic read;
    logic freed;
    logic returned;
    logic token_done;
    logic list_free;
    logic list_asked;

    always_comb begin
      granted      = grant_any && grant_slot == slot_index_t'(slot);
      beat_written = 1'b0;
      token        = 1'b0;
      committed    = 1'b0;
      answered     = 1'b0;
      released     = 1'b0;
      read         = 1'b0;
      freed        = 1'b0;
      token_done   = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (u_core.u_buffer.u_freelist.done_valid[port] && u_core.u_buffer.u_freelist.done_release[port]
            && u_core.u_buffer.u_freelist.done_slot[port] == slot_index_t'(slot)) begin
          token_done = 1'b1;
        end
        if (write_fire[port] && write_slot[port] == slot_index_t'(slot)) begin
          if (write_token[port]) begin
            token = 1'b1;
          end else begin
            beat_written = 1'b1;
          end
        end
        // A commit without a slot names none
        if (commit_slotted[port] && commit_slot[port] == slot_index_t'(slot)) begin
          committed = 1'b1;
        end
        if (commit_owned[port] && commit_held[port] && commit_slot_q[port] == slot_index_t'(slot)) begin
          answered = 1'b1;
        end
        if (release_real[port] && release_slot[port] == slot_index_t'(slot)) begin
          released = 1'b1;
        end
        if (read_fire[port] && read_slot[port] == slot_index_t'(slot)) begin
          read = 1'b1;
        end
        if (free_fire[port] && free_slot[port] == slot_index_t'(slot)) begin
          freed = 1'b1;
        end
      end
      returned = return_valid && return_slot == slot_index_t'(slot);
      slot_regrant[slot] = granted && slot_lap[slot];
      list_free  = u_core.u_buffer.u_freelist.pool[slot]
          || (u_core.u_buffer.u_freelist.candidate_valid
              && u_core.u_buffer.u_freelist.candidate == slot_index_t'(slot));
      list_asked = u_core.u_buffer.u_freelist.freed[slot] || returned;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_state[slot] <= SLOT_FREE;
        slot_token[slot] <= 1'b0;
        slot_asked[slot] <= 1'b0;
        slot_lap[slot]   <= 1'b0;
        slot_read[slot]  <= 1'b0;
      end else begin
        if (granted) begin
          slot_state[slot] <= SLOT_WRITTEN;
          slot_unit[slot]  <= grant_port;
          slot_read[slot]  <= 1'b0;
        end
        if (read) begin
          slot_read[slot] <= 1'b1;
        end

        // Lap: held, released, read and freed, then granted again
        if (returned && slot_state[slot] == SLOT_READ && slot_read[slot]) begin
          slot_lap[slot] <= 1'b1;
        end
        if (token) begin
          slot_token[slot] <= 1'b1;
        end
        if (token_done) begin
          slot_token[slot] <= 1'b0;
          slot_asked[slot] <= 1'b1;
        end
        if (answered) begin
          slot_state[slot]  <= SLOT_HELD;
          slot_stream[slot] <= commit_stream_q[slot_unit[slot]];
        end
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (release_real[port] && release_slot[port] == slot_index_t'(slot)) begin
            slot_state[slot] <= SLOT_READ;
            slot_unit[slot]  <= 1'(port);
          end
        end
        if (freed) begin
          slot_asked[slot] <= 1'b1;
        end
        if (returned) begin
          slot_state[slot] <= SLOT_FREE;
          slot_asked[slot] <= 1'b0;
        end
      end
    end

    // Slot conservation
    always_comb begin
      if (`SLOT_CHECKS && rst_n && !start) begin
        assert (list_free == (slot_state[slot] == SLOT_FREE));
        assert (list_asked == slot_asked[slot]);
        if (slot_state[slot] != SLOT_WRITTEN) begin
          assert (!slot_token[slot]);
        end
        if (slot_state[slot] == SLOT_FREE || slot_state[slot] == SLOT_HELD) begin
          assert (!slot_asked[slot]);
        end
        if (token_done) begin
          assert (slot_token[slot]);
        end
        if (granted) begin
          assert (slot_state[slot] == SLOT_FREE);
        end
        if (beat_written || token || committed || answered) begin
          assert (slot_state[slot] == SLOT_WRITTEN && !slot_token[slot] && !slot_asked[slot]);
        end
        if (released) begin
          assert (slot_state[slot] == SLOT_HELD);
        end
        if (read || freed) begin
          assert ((slot_state[slot] == SLOT_READ || released) && !slot_asked[slot]);
        end
        if (returned) begin
          assert (slot_asked[slot]);
        end
      end
    end
  end

  // Who asks what of a slot
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_slot_user
    always_comb begin
      if (`SLOT_CHECKS && rst_n && !start) begin
        if (write_fire[port]) begin
          assert (slot_unit[write_slot[port]] == 1'(port));
        end
        if (commit_slotted[port]) begin
          assert (slot_unit[commit_slot[port]] == 1'(port));
        end
        if (commit_owned[port]) begin
          assert (slot_state[commit_slot_q[port]] == SLOT_WRITTEN);
          assert (slot_unit[commit_slot_q[port]] == 1'(port));
        end
        if (release_real[port]) begin
          assert (slot_stream[release_slot[port]] == request_stream_q[port]);
        end
        // An idle output can read and free in the cycle of its release answer
        if (read_fire[port]) begin
          assert (slot_unit[read_slot[port]] == 1'(port)
                  || (release_real[port] && release_slot[port] == read_slot[port]));
        end
        if (free_fire[port]) begin
          assert (slot_unit[free_slot[port]] == 1'(port)
                  || (release_real[port] && release_slot[port] == free_slot[port]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Picked packet
  // ---------------------------------------------------------------------------
  // One input packet of the watched stream carries the tag. It is followed
  // through its slot grant and commit answer to the outputs. It is late when
  // its sequence has already been released.
  logic   tag_taken;
  logic   tag_port;
  seq_t   tag_seq;
  logic   tag_late;
  logic   tag_slot_valid;
  slot_t  tag_slot;
  logic   tag_answered;
  logic   tag_held;
  logic   tag_sent;
  logic   tag_out;
  seq_t   tag_out_seq;
  group_t tag_out_group;
  logic   tag_in_slot;
  logic   tag_release;
  seq_t   tag_release_seq;
  logic   tag_released;
  logic   tag_staged;
  seq_t   tag_staged_seq;
  logic   tag_staged_seen;

  always_comb begin
    tag_out       = 1'b0;
    tag_out_seq   = '0;
    tag_out_group = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (out_header[port] && !out_fields[port].fill
          && out_fields[port].user_flags == TAG_FLAGS) begin
        tag_out       = 1'b1;
        tag_out_seq   = out_fields[port].seq;
        tag_out_group = out_fields[port].group;
      end
    end
  end

  // A real release of the slot while the tagged packet owns it
  always_comb begin
    tag_release     = 1'b0;
    tag_release_seq = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (tag_in_slot && release_real[port] && release_slot[port] == slot_index_t'(tag_slot)) begin
        tag_release     = 1'b1;
        tag_release_seq = release_seq[port];
      end
    end
  end

  always_comb begin
    tag_staged     = 1'b0;
    tag_staged_seq = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (staged_header[port] && !staged_fields[port].fill
          && staged_fields[port].user_flags == TAG_FLAGS) begin
        tag_staged     = 1'b1;
        tag_staged_seq = staged_fields[port].seq;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_in_slot     <= 1'b0;
      tag_released    <= 1'b0;
      tag_staged_seen <= 1'b0;
    end else begin
      if (tag_release) begin
        tag_released <= 1'b1;
      end
      if (tag_staged) begin
        tag_staged_seen <= 1'b1;
      end
      if (return_valid && tag_slot_valid && return_slot == slot_index_t'(tag_slot)) begin
        tag_in_slot <= 1'b0;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (slot_grant[port] && slot_flags[port] == TAG_FLAGS) begin
          tag_in_slot <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_used       <= 1'b0;
      tag_taken      <= 1'b0;
      tag_slot_valid <= 1'b0;
      tag_answered   <= 1'b0;
      tag_held       <= 1'b0;
      tag_sent       <= 1'b0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (in_tag[port]) begin
          tag_used <= 1'b1;
          tag_taken <= 1'b1;
          tag_port <= 1'(port);
          tag_seq <= in_seq[port];
          tag_late <= seq_before(
              in_seq[port], watch_release ? watch_release_seq + 1'b1 : release_next
          );
        end
        if (slot_grant[port] && slot_flags[port] == TAG_FLAGS) begin
          tag_slot_valid <= 1'b1;
          tag_slot       <= slot_t'(slot_granted[port]);
        end
      end

      if (tag_slot_valid && !tag_answered && commit_owned[tag_port]
          && commit_slot_q[tag_port] == slot_index_t'(tag_slot)) begin
        tag_answered <= 1'b1;
        tag_held     <= commit_held[tag_port];
      end

      if (tag_out) begin
        tag_sent <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Order and drop properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (`ORDER_CHECKS && rst_n && !start) begin
      if (watch_release) begin
        assert (watch_release_seq == release_next);
        assert (!watch_release_twice);
        assert (watch_release_port == watch_port);
      end
      if (watch_staged) begin
        assert (staged_ok);
      end
      if (watch_out) begin
        assert (order_ok);
        assert (!watch_wrong_port);
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (out_header[port] && out_fields[port].fill) begin
          assert (out_fields[port].user_flags == '0);
        end
      end
    end
  end

  always_comb begin
    if (`DROP_CHECKS && rst_n && !start) begin
      if (tag_release) begin
        assert (tag_answered && tag_held && !tag_released);
        assert (!tag_late);
        assert (tag_release_seq == tag_seq);
      end
      if (tag_staged) begin
        assert (tag_released && !tag_staged_seen);
        assert (tag_held && !tag_late);
        assert (tag_staged_seq == tag_seq);
      end
      if (tag_out) begin
        assert (tag_taken && !tag_sent);
        assert (tag_held);
        assert (!tag_late);
        assert (tag_out_seq == tag_seq);
        assert (tag_out_group == group_t'(choice.watched));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fill bound of the watched stream
  // ---------------------------------------------------------------------------
  // One position s of the watched stream, chosen at reset, is followed from
  // t_due, the first cycle with G at or past s + L. A position made due by
  // the re-base of the first commit is skipped, because the re-base sets
  // G_exp as well and so decides it at once. s must not expire within
  // T x TICK cycles of t_due, and by FILL_MARGIN cycles past that it is
  // held, released, expired, below the force point or flushed.
  localparam int FILL_MARGIN = 8;

  seq_t          fill_seq;
  seq_t          fill_seq_held;
  stream_index_t fill_stream;
  seq_t          fill_head;
  logic          fill_passed;
  logic          fill_held;
  logic          fill_expired;
  logic          fill_decided;
  logic          fill_due;
  logic          fill_due_seen;
  logic          fill_skip;
  logic          fill_g_valid_q;
  int            fill_age;
  int            fill_ticks;

  always_ff @(posedge clk) begin
    fill_seq_held <= fill_seq;
  end

  assign fill_seq    = start ? in_fill_seq : fill_seq_held;
  assign fill_stream = stream_index_t'(choice.watched);
  assign fill_ticks  = 2 * int'(choice.timeout);
  assign fill_head   = u_core.u_stream.next_expected[fill_stream];
  assign fill_passed = seq_before(fill_seq, fill_head);
  assign fill_held   = !fill_passed && seq_diff(fill_seq, fill_head) < WINDOW
      && u_core.u_stream.held[fill_stream][$clog2(WINDOW)'(fill_seq)];
  assign fill_expired = u_core.u_stream.gexp_valid
      && !seq_before(u_core.u_stream.gexp_minus_lag, fill_seq);
  assign fill_decided = fill_expired
      || seq_before(fill_seq, u_core.u_stream.u_context.force_point[fill_stream])
      || (u_core.u_stream.flush_running
          && stream_index_t'(u_core.u_stream.u_context.flush_stream) == fill_stream
          && seq_before(fill_seq, u_core.u_stream.flush_point));
  assign fill_due = u_core.route_bus.g_valid
      && !seq_before(u_core.route_bus.g, fill_seq + seq_t'(choice.due_lag));

  always_comb begin
    assume (near_zero(in_fill_seq));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_due_seen  <= 1'b0;
      fill_skip      <= 1'b0;
      fill_g_valid_q <= 1'b0;
      fill_age       <= 0;
    end else begin
      fill_g_valid_q <= u_core.route_bus.g_valid;
      if (!fill_due_seen) begin
        fill_due_seen <= fill_due;
        fill_skip     <= fill_due && !fill_g_valid_q;
        fill_age      <= 1;
      end else if (fill_age < 64) begin
        fill_age <= fill_age + 1;
      end
    end
  end

  always_comb begin
    if (`FILL_CHECKS && rst_n && !start) begin
      // Never expired before T ticks
      if (!fill_passed && !fill_held && !(fill_due_seen && fill_skip)
          && (!fill_due_seen || fill_age < fill_ticks)) begin
        assert (!fill_expired);
      end

      // Decided at the latest T x TICK + FILL_MARGIN cycles after t_due
      if (fill_due_seen && !fill_skip && fill_age >= fill_ticks + FILL_MARGIN) begin
        assert (fill_passed || fill_held || fill_decided);
      end
    end
  end

  // First beat of the fill of s at an output
  logic fill_wire;

  always_comb begin
    fill_wire = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (out_header[port] && out_fields[port].fill && out_fields[port].seq == fill_seq
          && out_fields[port].group == group_t'(choice.watched)) begin
        fill_wire = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  logic truncated_seen;
  logic token_return;
  logic late_commit_answer;
  logic late_lookup_answer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      truncated_seen <= 1'b0;
    end else if (truncated[0] || truncated[1]) begin
      truncated_seen <= 1'b1;
    end
  end

  always_comb begin
    token_return       = 1'b0;
    late_commit_answer = 1'b0;
    late_lookup_answer = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (return_valid && return_slot == slot_index_t'(slot)
          && slot_state[slot] == SLOT_WRITTEN) begin
        token_return = 1'b1;
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (commit_late[port]) begin
        late_commit_answer = 1'b1;
      end
      if (lookup_late[port]) begin
        late_lookup_answer = 1'b1;
      end
    end
  end

  logic        slot_regrant_any;

  always_comb begin
    slot_regrant_any = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_regrant_any |= slot_regrant[slot];
    end
  end

  logic [14:0] reach;

  assign reach = {
    fill_wire && fill_due_seen && !fill_skip,
    slot_regrant_any,
    tag_staged,
    tag_release,
    watch_release && release_next != '0,
    watch_staged && staged_seen && !staged_gap && watch_staged_seq == staged_next,
    header_count[0] == 2'd2 && header_count[1] == 2'd2,
    late_lookup_answer,
    late_commit_answer,
    u_core.flush_bus.cmd_ack && !u_core.flush_bus.cmd_error,
    truncated_seen && token_return,
    tag_out,
    watch_out && watch_fill,
    watch_out && watch_count == 2'd1 && !order_gap && watch_seq == order_next,
    watch_out
  };

  // A reach run turns covers into an assertion, so that the bounded engine
  // finds the first cycle. REACH names one cover. REACH_ALL asks for one
  // trace that reaches the drops, the flush, the truncation and the tagged
  // packet up to its header in the output FIFO. The headers of the watched
  // stream at the output and the fill of s have runs of their own.
  localparam logic [14:0] REACH_ALL_MASK = 15'b001_1000_1111_0000;

  logic [14:0] reach_seen;

  always_ff @(posedge clk) begin
    if (start || !rst_n) begin
      reach_seen <= '0;
    end else begin
      reach_seen <= reach_seen | reach;
    end
  end

  always_comb begin
    if (rst_n && !start) begin
`ifdef REACH_ALL
      assert (((reach_seen | reach) & REACH_ALL_MASK) != REACH_ALL_MASK);
`elsif REACH
      assert (!reach[`REACH]);
`else
      for (int index = 0; index < 15; index++) begin
        cover (reach[index]);
      end
`endif
    end
  end

endmodule
