// =============================================================================
// cpr_core_epoch_formal.sv : epoch and fill bound proofs of cpr_core
// =============================================================================

module cpr_core_epoch_formal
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

  // Input unit models: lookups and commits
  input logic    lookup_start [NUM_PORTS],
  input source_t lookup_source[NUM_PORTS],
  input group_t  lookup_group [NUM_PORTS],
  input seq_t    lookup_seq   [NUM_PORTS],
  input logic    commit_start [NUM_PORTS],
  input slot_t   commit_slot  [NUM_PORTS],

  // Watched stream and sequence, constant over the run
  input stream_t watch_stream,
  input seq_t    watch_seq,

  // Route records of both copies at reset, used by the move task
  input route_t start_record[NUM_STREAMS],
  input route_t start_shadow[NUM_STREAMS]
);

  localparam int STREAM_INDEX_BITS = $clog2(NUM_STREAMS);
  localparam int PORT_INDEX_BITS   = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // Sequences stay below SEQ_LIMIT, so that serial order equals numeric order
  localparam seq_t SEQ_LIMIT = 32'd256;

  // Timer settings of the proof: the smallest prescaler and timeout
  localparam logic [15:0] TICK    = 16'd2;
  localparam logic [ 9:0] TIMEOUT = 10'd1;
  localparam int          TICKS   = int'(TICK) * int'(TIMEOUT);

  // Fill decision no later than this many cycles after t_due
  localparam int FILL_DECIDE = TICKS + 8;

  typedef logic [STREAM_INDEX_BITS-1:0] stream_index_t;
  typedef logic [PORT_INDEX_BITS-1:0]   port_index_t;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic  s_axis_tvalid[NUM_PORTS];
  logic  s_axis_tready[NUM_PORTS];
  beat_t s_axis_tdata [NUM_PORTS];
  keep_t s_axis_tkeep [NUM_PORTS];
  logic  s_axis_tlast [NUM_PORTS];
  logic  m_axis_tvalid[NUM_PORTS];
  logic  m_axis_tready[NUM_PORTS];
  beat_t m_axis_tdata [NUM_PORTS];
  keep_t m_axis_tkeep [NUM_PORTS];
  logic  m_axis_tlast [NUM_PORTS];
  logic  pready;
  logic  pslverr;
  logic  irq;
  logic [31:0] prdata;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_tie
    assign s_axis_tvalid[port] = 1'b0;
    assign s_axis_tdata[port]  = '0;
    assign s_axis_tkeep[port]  = '1;
    assign s_axis_tlast[port]  = 1'b0;
    assign m_axis_tready[port] = 1'b1;
  end

  cpr_core #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS),
    .WINDOW     (WINDOW),
    .NUM_SLOTS    (NUM_SLOTS),
    .PAYLOAD_SHIFT(PAYLOAD_SHIFT)
  ) dut (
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
  // One reset at the start, constant watch point
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  logic checks_on;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign checks_on = started && rst_n;

  always_comb begin
    assume (rst_n == started);
    assume (32'(watch_stream) < NUM_STREAMS);
    assume (watch_seq < SEQ_LIMIT);
  end

  always_ff @(posedge clk) begin
    if (started) begin
      assume (watch_stream == $past(watch_stream));
      assume (watch_seq == $past(watch_seq));
    end
  end

  // ---------------------------------------------------------------------------
  // Input unit cut
  // ---------------------------------------------------------------------------
  // Each input has one packet in flight: a lookup held until taken, its
  // answer, and for a routed packet a commit of the answered stream and epoch
  // at a free later cycle, held until taken. Payloads are not modelled and
  // slot numbers are free.
  typedef enum logic [2:0] {
    INPUT_IDLE,
    INPUT_LOOKUP,
    INPUT_ANSWER,
    INPUT_ROUTED,
    INPUT_COMMIT,
    INPUT_RESULT
  } input_state_e;

  input_state_e input_state  [NUM_PORTS];
  source_t      input_source [NUM_PORTS];
  group_t       input_group  [NUM_PORTS];
  seq_t         input_seq    [NUM_PORTS];
  stream_t      input_stream [NUM_PORTS];
  epoch_t       input_epoch  [NUM_PORTS];
  slot_t        input_slot   [NUM_PORTS];
  logic         lookup_taken [NUM_PORTS];
  logic         lookup_done  [NUM_PORTS];
  logic         lookup_routed[NUM_PORTS];
  stream_t      lookup_stream[NUM_PORTS];
  epoch_t       lookup_epoch [NUM_PORTS];
  logic         commit_taken [NUM_PORTS];
  logic         commit_done  [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_input
    always_comb begin
      assume (dut.lookup_bus[port].req_valid == (rst_n && input_state[port] == INPUT_LOOKUP));
      assume (dut.lookup_bus[port].req_source == input_source[port]);
      assume (dut.lookup_bus[port].req_group == input_group[port]);
      assume (dut.lookup_bus[port].req_seq == input_seq[port]);
      assume (dut.commit_bus[port].valid == (rst_n && input_state[port] == INPUT_COMMIT));
      assume (dut.commit_bus[port].stream == input_stream[port]);
      assume (dut.commit_bus[port].seq == input_seq[port]);
      assume (dut.commit_bus[port].slot == input_slot[port]);
      assume (dut.commit_bus[port].epoch == input_epoch[port]);
    end

    assign lookup_taken[port]  = dut.lookup_bus[port].req_valid && dut.lookup_bus[port].req_ready;
    assign lookup_done[port]   = dut.lookup_bus[port].rsp_valid;
    assign lookup_routed[port] = dut.lookup_bus[port].rsp_result == LOOKUP_ROUTED;
    assign lookup_stream[port] = dut.lookup_bus[port].rsp_stream;
    assign lookup_epoch[port]  = dut.lookup_bus[port].rsp_epoch;
    assign commit_taken[port]  = dut.commit_bus[port].valid && dut.commit_bus[port].ready;
    assign commit_done[port]   = dut.commit_bus[port].rsp_valid;

    always_comb begin
      if (started && lookup_start[port]) begin
        assume (input_state[port] == INPUT_IDLE);
        assume (lookup_seq[port] < SEQ_LIMIT);
      end
      if (started && commit_start[port]) begin
        assume (input_state[port] == INPUT_ROUTED);
        assume (32'(commit_slot[port]) < NUM_SLOTS);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        input_state[port] <= INPUT_IDLE;
      end else begin
        case (input_state[port])
          INPUT_IDLE: begin
            if (lookup_start[port]) begin
              input_state[port] <= INPUT_LOOKUP;
            end
          end
          INPUT_LOOKUP: begin
            if (lookup_taken[port]) begin
              input_state[port] <= INPUT_ANSWER;
            end
          end
          INPUT_ANSWER: begin
            if (lookup_done[port]) begin
              input_state[port] <= lookup_routed[port] ? INPUT_ROUTED : INPUT_IDLE;
            end
          end
          INPUT_ROUTED: begin
            if (commit_start[port]) begin
              input_state[port] <= INPUT_COMMIT;
            end
          end
          INPUT_COMMIT: begin
            if (commit_taken[port]) begin
              input_state[port] <= INPUT_RESULT;
            end
          end
          default: begin
            if (commit_done[port]) begin
              input_state[port] <= INPUT_IDLE;
            end
          end
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (lookup_start[port]) begin
        input_source[port] <= lookup_source[port];
        input_group[port]  <= lookup_group[port];
        input_seq[port]    <= lookup_seq[port];
      end
      if (lookup_done[port]) begin
        input_stream[port] <= lookup_stream[port];
        input_epoch[port]  <= lookup_epoch[port];
      end
      if (commit_start[port]) begin
        input_slot[port] <= commit_slot[port];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control unit cut: configuration
  // ---------------------------------------------------------------------------
  // The configuration is a free input held at one run setting. The due lag
  // and the jump limit are free constants.
  config_t cfg;

  assign cfg = dut.cfg;

  always_comb begin
    assume (cfg.size_code == SIZE_256);
    assume (cfg.version == CFG_VERSION_RESET);
    assume (cfg.tick_prescaler == TICK);
    assume (cfg.timeout == TIMEOUT);
    assume (cfg.due_lag >= 5'd1 && cfg.due_lag <= 5'(LAG_MAX));
    assume (cfg.jump_limit >= 5'd1 && cfg.jump_limit <= cfg.due_lag);
    assume (cfg.admission_bound == CFG_ADMIT_RESET);
    assume (cfg.stream_cap == CFG_STREAM_CAP_RESET);
    assume (cfg.output_cap == CFG_OUTPUT_CAP_RESET);
    assume (cfg.stall_limit == CFG_STALL_RESET);
    assume (cfg.output_enable == '1);
  end

  always_ff @(posedge clk) begin
    if (started) begin
      assume (cfg == $past(cfg));
    end
  end

  // ---------------------------------------------------------------------------
  // Control unit cut: table writes, commits and flushes
  // ---------------------------------------------------------------------------
  // Table accesses are shadow writes held until done. A commit or flush
  // command is a one-cycle pulse, and a flush waits for the previous answer.
  logic         access_valid;
  logic         access_write;
  logic         access_active;
  table_index_t access_index;
  table_entry_t access_entry;
  logic         access_done;
  logic         commit_valid;
  seq_t         commit_boundary;
  logic         flush_valid;
  logic         flush_waiting;

  assign access_valid    = dut.table_bus.access_valid;
  assign access_write    = dut.table_bus.access_write;
  assign access_active   = dut.table_bus.access_active;
  assign access_index    = dut.table_bus.access_index;
  assign access_entry    = table_entry_t'(dut.table_bus.access_wdata);
  assign access_done     = dut.table_bus.access_done;
  assign commit_valid    = dut.table_bus.commit_valid;
  assign commit_boundary = dut.table_bus.commit_boundary;
  assign flush_valid     = dut.flush_bus.cmd_valid;

  always_comb begin
    if (access_valid) begin
      assume (access_write && !access_active);
    end
    if (flush_valid) begin
      assume (!flush_waiting);
    end
    if (commit_valid) begin
      assume (commit_boundary != '0 && commit_boundary < SEQ_LIMIT);
    end
  end

  logic access_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_held <= 1'b0;
    end else begin
      access_held <= access_valid && !access_done;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_waiting <= 1'b0;
    end else if (flush_valid) begin
      flush_waiting <= 1'b1;
    end else if (dut.flush_bus.cmd_ack) begin
      flush_waiting <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (started && $past(rst_n)) begin
      if (access_held) begin
        assume (access_valid);
        assume (access_index == $past(access_index));
        assume (access_entry == $past(access_entry));
      end
      if ($past(commit_valid)) begin
        assume (!commit_valid);
      end
      if ($past(flush_valid)) begin
        assume (!flush_valid);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event budget
  // ---------------------------------------------------------------------------
  // A run holds at most one table write, one commit command and one lookup
  // per input, and no flush. Wider budgets did not finish the depth below
  // in the run time.
  localparam int WRITE_LIMIT  = 1;
  localparam int COMMIT_LIMIT = 1;
  localparam int FLUSH_LIMIT  = 0;
  localparam int LOOKUP_LIMIT = 1;

  int write_count;
  int commit_count;
  int flush_count;
  int lookup_count[NUM_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_count  <= 0;
      commit_count <= 0;
      flush_count  <= 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        lookup_count[port] <= 0;
      end
    end else begin
      write_count  <= write_count + int'(access_valid && !access_held);
      commit_count <= commit_count + int'(commit_valid);
      flush_count  <= flush_count + int'(flush_valid);
      for (int port = 0; port < NUM_PORTS; port++) begin
        lookup_count[port] <= lookup_count[port] + int'(lookup_start[port]);
      end
    end
  end

  always_comb begin
    if (started) begin
      assume (write_count <= WRITE_LIMIT);
      assume (commit_count <= COMMIT_LIMIT);
      assume (flush_count <= FLUSH_LIMIT);
      for (int port = 0; port < NUM_PORTS; port++) begin
        assume (lookup_count[port] <= LOOKUP_LIMIT);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Remap table cut
  // ---------------------------------------------------------------------------
  // The table RAMs are cut and the clear after reset is taken as done. A
  // lookup that reads a valid entry gets one that agrees with the route
  // record of its stream in the copy it read: attached, same port, and the
  // source and group of the header.
  table_index_t lookup_index [3];
  table_entry_t lookup_entry;
  route_t       lookup_record;

  always_comb begin
    assume (!dut.u_remap.clearing_q);
  end

  always_ff @(posedge clk) begin
    if (dut.u_remap.grant_fire) begin
      lookup_index[1] <= dut.u_remap.req_index[dut.u_remap.grant_port];
    end
    if (dut.u_remap.stage1_valid_q) begin
      lookup_index[2] <= lookup_index[1];
    end
  end

  assign lookup_entry  = dut.u_remap.entry;
  assign lookup_record = (dut.u_remap.stage2_copy_q == dut.u_remap.role_q)
                       ? dut.u_remap.active_record_q[stream_index_t'(lookup_entry.stream)]
                       : dut.u_remap.shadow_record_q[stream_index_t'(lookup_entry.stream)];

  always_comb begin
    if (started && dut.u_remap.stage2_valid_q && lookup_entry.valid) begin
      assume (32'(lookup_entry.stream) < NUM_STREAMS);
      assume (lookup_record.attached);
      assume (lookup_record.port == lookup_entry.port);
      assume ({lookup_record.source, lookup_record.group} == lookup_index[2]);
    end
  end

  // ---------------------------------------------------------------------------
  // G record cut
  // ---------------------------------------------------------------------------
  // With a timeout of one tick the record read returns the G written at the
  // tick before the one that issued the read.
  logic tick;
  seq_t record_last;
  seq_t record_before;
  seq_t record_expect;

  assign tick = dut.u_stream.u_expiry.tick;

  always_ff @(posedge clk) begin
    if (tick) begin
      record_last   <= dut.route_bus.g;
      record_before <= record_last;
    end
    if (dut.u_stream.u_expiry.read_issue) begin
      record_expect <= record_before;
    end
  end

  always_comb begin
    if (started && dut.u_stream.u_expiry.read_returned) begin
      assume (dut.u_stream.u_expiry.record_data == record_expect);
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer cut
  // ---------------------------------------------------------------------------
  // Reads return in order after a free delay. Read data, flags and the free
  // handshake are free.
  int read_open[NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_buffer
    always_comb begin
      if (dut.read_bus[port].rsp_valid) begin
        assume (read_open[port] > 0);
      end
      assume (read_open[port] <= 4);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_open[port] <= 0;
      end else begin
        read_open[port] <= read_open[port]
                         + int'(dut.read_bus[port].req_valid && dut.read_bus[port].req_ready)
                         - int'(dut.read_bus[port].rsp_valid);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference commit model
  // ---------------------------------------------------------------------------
  // Route records of every stream in both copies, the armed boundary and the
  // epoch, kept from the table writes, arms and swaps.
  route_t ref_active [NUM_STREAMS];
  route_t ref_shadow [NUM_STREAMS];
  logic   ref_armed;
  seq_t   ref_boundary;
  epoch_t ref_epoch;
  seq_t   ref_request;
  table_index_t written_index;
  table_entry_t written_entry;
  logic   ref_any_attached;
  seq_t   ref_arm_boundary;
  logic   arm;
  logic   swap;
  logic   write_accept;

  assign arm           = dut.u_remap.arm;
  assign ref_request   = dut.u_remap.commit_boundary_q;
  assign written_index = dut.u_remap.access_index_q;
  assign written_entry = dut.u_remap.access_entry_q;
  assign swap         = dut.u_remap.retire_swap;
  assign write_accept = dut.u_remap.write_accept;

  always_comb begin
    ref_any_attached = 1'b0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      ref_any_attached |= ref_active[stream].attached;
    end
    if (!ref_any_attached || !dut.route_bus.g_valid) begin
      ref_arm_boundary = ref_request;
    end else if (seq_diff(ref_request, dut.route_bus.g) > 0) begin
      ref_arm_boundary = ref_request;
    end else begin
      ref_arm_boundary = dut.route_bus.g + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
`ifdef MOVE
        ref_active[stream] <= start_record[stream];
        ref_shadow[stream] <= start_shadow[stream];
`else
        ref_active[stream] <= '0;
        ref_shadow[stream] <= '0;
`endif
      end
      ref_armed    <= 1'b0;
      ref_boundary <= '0;
      ref_epoch    <= '0;
    end else begin
      if (write_accept) begin
        for (int stream = 0; stream < NUM_STREAMS; stream++) begin
          if (ref_shadow[stream].attached
              && {ref_shadow[stream].source, ref_shadow[stream].group} == written_index) begin
            ref_shadow[stream].attached <= 1'b0;
          end
        end
        if (written_entry.valid) begin
          ref_shadow[stream_index_t'(written_entry.stream)] <= '{
            attached: 1'b1,
            source: written_index[TABLE_INDEX_BITS-1:GROUP_BITS],
            group: written_index[GROUP_BITS-1:0],
            port: written_entry.port,
            dest: written_entry.dest
          };
        end
      end
      if (arm) begin
        ref_armed    <= 1'b1;
        ref_boundary <= ref_arm_boundary;
      end
      if (swap) begin
        ref_armed  <= 1'b0;
        ref_epoch  <= ref_epoch + 1'b1;
        ref_active <= ref_shadow;
      end
    end
  end

`ifdef MOVE
  // ---------------------------------------------------------------------------
  // Route records cut
  // ---------------------------------------------------------------------------
  // The move task starts with the watched stream attached on a free output
  // in the active copy, and attached on a free output or detached in the
  // shadow copy, as after a shadow write. Its commit can therefore move or
  // detach the stream, and its one table write can change the shadow again.
  // The proof script cuts both record copies of the remap, and they follow
  // the reference from that start. It also cuts the valid flag of G and sets
  // it from the first cycle after reset, because an attached stream implies
  // a valid G. The start is the state after a re-base at boundary 0, a
  // lookup of sequence 0 and a shadow write, except that G_exp is first
  // loaded T ticks later instead of at the re-base.
  always_comb begin
    assume (dut.u_remap.u_station.g_valid == started);
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      assume (32'(start_record[stream].port) < NUM_PORTS);
      assume (start_record[stream].attached
              == (stream_index_t'(stream) == stream_index_t'(watch_stream)));
      assume (32'(start_shadow[stream].port) < NUM_PORTS);
      if (stream_index_t'(stream) != stream_index_t'(watch_stream)) begin
        assume (!start_shadow[stream].attached);
      end
      if (started) begin
        assume (dut.u_remap.active_record_q[stream] == ref_active[stream]);
        assume (dut.u_remap.shadow_record_q[stream] == ref_shadow[stream]);
      end
    end
  end

`endif
  // Route and epoch of the watched stream for the watched sequence
  logic   watch_shadow;
  route_t watch_route;
  epoch_t watch_epoch;

  assign watch_shadow = ref_armed && !seq_before(watch_seq, ref_boundary);
  assign watch_route  = watch_shadow ? ref_shadow[stream_index_t'(watch_stream)]
                                     : ref_active[stream_index_t'(watch_stream)];
  assign watch_epoch  = ref_epoch + epoch_t'(watch_shadow);

  // ---------------------------------------------------------------------------
  // Output headers
  // ---------------------------------------------------------------------------
  // The egress writes headers into its output FIFO in the order of its
  // release answers, so the header of the watched release is found by
  // counting header writes on its port. The FIFO data array is cut.
  logic    header_write [NUM_PORTS];
  header_t header_fields[NUM_PORTS];
  int      write_ahead  [NUM_PORTS];
  logic    asked_watch  [NUM_PORTS];
  route_t  asked_route  [NUM_PORTS];
  epoch_t  asked_epoch  [NUM_PORTS];
  logic    watch_answer [NUM_PORTS];
  logic    answer_valid [NUM_PORTS];
  logic    answer_fill  [NUM_PORTS];
  route_t  answer_route [NUM_PORTS];
  epoch_t  answer_epoch [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_out
    assign header_write[port]  = dut.g_port[port].u_egress.header_write;
    assign header_fields[port] = header_unpack(dut.g_port[port].u_egress.header_write_data);
    assign answer_valid[port]  = dut.release_bus[port].rsp_valid;
    assign answer_fill[port]   = dut.release_bus[port].rsp_fill;
    assign answer_route[port]  = dut.release_bus[port].rsp_route;
    assign answer_epoch[port]  = dut.release_bus[port].rsp_epoch;
    assign watch_answer[port]  = answer_valid[port] && asked_watch[port]
                              && dut.release_bus[port].rsp_seq == watch_seq;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ahead[port] <= 0;
        asked_watch[port] <= 1'b0;
      end else begin
        write_ahead[port] <= write_ahead[port] + int'(answer_valid[port])
                           - int'(header_write[port]);

        // The route is taken when the stream unit takes the request
        if (dut.release_bus[port].req_valid && dut.release_bus[port].req_ready) begin
          asked_watch[port] <= dut.release_bus[port].req_stream == watch_stream;
          asked_route[port] <= watch_route;
          asked_epoch[port] <= watch_epoch;
        end else if (answer_valid[port]) begin
          asked_watch[port] <= 1'b0;
        end
      end
    end
  end

  // The first answer of the watched stream and sequence is followed
  logic        tracked;
  logic        tracked_written;
  port_index_t tracked_port;
  int          tracked_ahead;
  route_t      tracked_route;
  epoch_t      tracked_epoch;
  logic        tracked_fill;
  logic        watch_write;

  assign watch_write = tracked && !tracked_written && tracked_ahead == 0
                    && header_write[tracked_port];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked         <= 1'b0;
      tracked_written <= 1'b0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (watch_answer[port] && !tracked) begin
          tracked       <= 1'b1;
          tracked_port  <= port_index_t'(port);
          tracked_ahead <= write_ahead[port] - int'(header_write[port]);
          tracked_route <= asked_route[port];
          tracked_epoch <= asked_epoch[port];
          tracked_fill  <= answer_fill[port];
        end
      end
      if (tracked && header_write[tracked_port]) begin
        tracked_written <= tracked_written || tracked_ahead == 0;
        tracked_ahead   <= tracked_ahead - 1;
      end
    end
  end

`ifdef EPOCH
`ifndef WITNESS
  // ---------------------------------------------------------------------------
  // Epoch atomicity
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checks_on) begin
      // A commit arms at the boundary of the arming rules
      if (dut.route_bus.arm_pulse) begin
        assert (dut.route_bus.boundary == ref_boundary);
        assert (dut.route_bus.epoch == ref_epoch);
      end

      // The release answer of the watched sequence carries its own route
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (watch_answer[port]) begin
          assert (asked_route[port].attached);
          assert (asked_route[port].port == port_t'(port));
          assert (answer_route[port] == asked_route[port]);
          assert (answer_epoch[port] == asked_epoch[port]);
        end
      end

      // The output header of the watched sequence is rewritten by that route
      if (watch_write) begin
        assert (header_fields[tracked_port].seq == watch_seq);
        assert (header_fields[tracked_port].fill == tracked_fill);
        assert (header_fields[tracked_port].source == tracked_route.source);
        assert (header_fields[tracked_port].group == tracked_route.group);
        assert (header_fields[tracked_port].dest == tracked_route.dest);
        assert (header_fields[tracked_port].epoch == tracked_epoch);
      end
    end
  end
`endif
`endif

`ifdef FILL
  // ---------------------------------------------------------------------------
  // Fill within the timeout plus the bound
  // ---------------------------------------------------------------------------
  // t_due is the first cycle with G at or past watch_seq + L while the
  // watched stream is attached for watch_seq.
  stream_index_t watch_index;
  seq_t          watch_head;
  logic          watch_held;
  logic          watch_expired;
  logic          watch_passed;
  logic          watch_due;
  logic          due_seen;
  int            due_age;

  assign watch_index   = stream_index_t'(watch_stream);
  assign watch_head    = dut.u_stream.u_context.next_expected[watch_index];
  assign watch_passed  = seq_before(watch_seq, watch_head);
  assign watch_held    = !watch_passed && seq_diff(watch_seq, watch_head) < WINDOW
                      && dut.u_stream.u_context.held[watch_index][$clog2(WINDOW)'(watch_seq)];
  assign watch_expired = dut.u_stream.gexp_valid
                      && !seq_before(dut.u_stream.gexp_minus_lag, watch_seq);
  assign watch_due     = dut.route_bus.g_valid && watch_route.attached
                      && !seq_before(dut.route_bus.g, watch_seq + seq_t'(cfg.due_lag));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_seen <= 1'b0;
      due_age  <= 0;
    end else if (!due_seen) begin
      due_seen <= watch_due;
      due_age  <= 1;
    end else if (due_age < FILL_DECIDE) begin
      due_age <= due_age + 1;
    end
  end

  // The watched head stays in place: no release is taken
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_no_release
    always_comb begin
      assume (!dut.release_bus[port].req_valid);
    end
  end

  always_comb begin
    if (checks_on) begin
      // Never expired before T ticks
      if (watch_route.attached && !watch_passed && (!due_seen || due_age < TICKS)) begin
        assert (!watch_expired);
      end

      // Decided at the latest FILL_DECIDE cycles after t_due
      if (due_seen && due_age >= FILL_DECIDE) begin
        assert (watch_passed || watch_held || watch_expired);
      end

    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Route change of the watched stream
  // ---------------------------------------------------------------------------
  // A commit moves the watched stream when it is attached in both copies at
  // the arm with different outputs, and detaches it when only the active
  // copy attaches it.
  logic   move_armed;
  logic   detach_armed;
  epoch_t change_epoch;
  logic   changed_answer;
  logic   changed_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_armed   <= 1'b0;
      detach_armed <= 1'b0;
    end else if (arm) begin
      move_armed <= ref_active[stream_index_t'(watch_stream)].attached
                 && ref_shadow[stream_index_t'(watch_stream)].attached
                 && ref_active[stream_index_t'(watch_stream)].port
                    != ref_shadow[stream_index_t'(watch_stream)].port;
      detach_armed <= ref_active[stream_index_t'(watch_stream)].attached
                   && !ref_shadow[stream_index_t'(watch_stream)].attached;
      change_epoch <= ref_epoch + 1'b1;
    end
  end

  always_comb begin
    changed_answer = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (watch_answer[port] && move_armed && asked_epoch[port] == change_epoch) begin
        changed_answer = 1'b1;
      end
    end
  end

  assign changed_write = watch_write && move_armed && tracked_epoch == change_epoch;

`ifdef WITNESS
  // ---------------------------------------------------------------------------
  // Reach of the header check
  // ---------------------------------------------------------------------------
  // These assertions are meant to fail: the counterexample shows the cycle in
  // which the epoch task first checks the header of a held packet, or the
  // move task a release answer by the new route of a moved stream (or, with
  // MOVE_HEADER, the header written for it).
  always_comb begin
    if (checks_on) begin
`ifdef MOVE_HEADER
      assert (!changed_write);
`elsif MOVE
      assert (!changed_answer);
`else
      assert (!(watch_write && !tracked_fill));
`endif
    end
  end
`endif

`ifdef REACH
  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (checks_on) begin
      cover (due_seen && due_age == FILL_DECIDE && watch_expired && !watch_held);
      cover (due_seen && due_age == TICKS && !watch_expired && !watch_held);
    end
  end
`endif

endmodule
