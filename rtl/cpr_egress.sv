// =============================================================================
// cpr_egress.sv : output port, release to AXI4-Stream master
// =============================================================================

module cpr_egress
  import cpr_pkg::*;
#(
    parameter int PORT_INDEX    = 0,
    parameter int NUM_STREAMS   = 64,
    parameter int PAYLOAD_SHIFT = 0
) (
    input logic    clk,
    input logic    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the output reads only its own configuration fields
    input config_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic  m_axis_tvalid,
    input  logic  m_axis_tready,
    output beat_t m_axis_tdata,
    output keep_t m_axis_tkeep,
    output logic  m_axis_tlast,

    cpr_release_if.egress release_bus,
    cpr_read_if.egress    read,

    output egress_events_t events
);

  localparam int FIFO_DEPTH = 16;
  localparam int INDEX_BITS = $clog2(FIFO_DEPTH);
  localparam int TAG_DEPTH = 32;
  localparam int TAG_BITS = $clog2(TAG_DEPTH);
  localparam int DESC_DEPTH = 2;
  localparam int DESC_BITS = $clog2(DESC_DEPTH);
  localparam int FREE_DEPTH = 8;
  localparam int FREE_BITS = $clog2(FREE_DEPTH);
  localparam int DISCARD_BITS = 5;
  localparam int STALL_BITS = 21;
  localparam int FILL_BITS = BEAT_INDEX_BITS + 1;

  // A free is reserved at a packet start, at a pick made while disabled and at
  // a dropped descriptor, and each checks room for all three. A packet takes
  // its reservation before its header can be presented, so a slow free port
  // never stalls the reads of a started packet.
  localparam int FREE_MARGIN = 3;

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [INDEX_BITS:0] fifo_count_t;
  typedef logic [TAG_BITS:0] tag_count_t;
  typedef logic [DESC_BITS:0] desc_count_t;
  typedef logic [FREE_BITS:0] free_count_t;
  typedef logic [FILL_BITS-1:0] fill_count_t;

  typedef struct packed {
    logic   fill;
    slot_t  slot;
    seq_t   seq;
    route_t route;
    epoch_t epoch;
  } descriptor_t;

  typedef struct packed {
    slot_t  slot;
    index_t index;
    logic   last;
    logic   junk;
  } read_tag_t;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_REAL,
    OUT_FILL,
    OUT_DROP
  } out_mode_e;

  // ---------------------------------------------------------------------------
  // Output enable
  // ---------------------------------------------------------------------------
  logic enabled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled <= 1'b0;
    end else begin
      enabled <= cfg.output_enable[PORT_INDEX];
    end
  end

  // ---------------------------------------------------------------------------
  // Signals shared between sections
  // ---------------------------------------------------------------------------
  logic        desc_room;
  logic        free_room;
  logic        desc_valid;
  descriptor_t desc_head;
  logic        desc_drop;
  logic        start;
  logic        busy;
  logic        header_pop;
  fifo_count_t fifo_count;
  index_t      alloc_index;

  // ---------------------------------------------------------------------------
  // Release requests
  // ---------------------------------------------------------------------------
  // The fate of a request is fixed when it is picked: a pick at a disabled
  // output reserves a free and its response is discarded, whatever the enable
  // does before the response returns.
  logic        pick;
  logic        pick_enable;
  logic        request_valid;
  logic        request_discard;
  logic        waiting;
  logic        waiting_discard;
  logic        rsp_keep;
  logic        rsp_drop;

  assign rsp_keep    = release_bus.rsp_valid && !waiting_discard;
  assign rsp_drop    = release_bus.rsp_valid && waiting_discard;
  assign pick_enable = (!waiting || release_bus.rsp_valid)
                       && (enabled ? desc_room : free_room);

  cpr_egress_arbiter #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .releasable (release_bus.releasable),
      .pick_enable(pick_enable),
      .pick       (pick),
      .req_valid  (request_valid),
      .req_stream (release_bus.req_stream),
      .req_ready  (release_bus.req_ready)
  );

  assign release_bus.req_valid = request_valid && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_discard <= 1'b0;
      waiting         <= 1'b0;
      waiting_discard <= 1'b0;
    end else begin
      if (pick) begin
        request_discard <= !enabled;
      end
      if (release_bus.req_valid && release_bus.req_ready) begin
        waiting         <= 1'b1;
        waiting_discard <= request_discard;
      end else if (release_bus.rsp_valid) begin
        waiting <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor queue
  // ---------------------------------------------------------------------------
  // A response that finds the queue empty goes straight to the issuer or to
  // the drop, so the first read can be asked for in the response cycle.
  descriptor_t                 desc_array [DESC_DEPTH];
  logic        [DESC_BITS-1:0] desc_read;
  logic        [DESC_BITS-1:0] desc_write;
  desc_count_t                 desc_count;
  descriptor_t                 rsp_desc;
  logic                        desc_take;
  logic                        desc_push;
  logic                        desc_pop;

  always_comb begin
    rsp_desc.fill  = release_bus.rsp_fill;
    rsp_desc.slot  = release_bus.rsp_slot;
    rsp_desc.seq   = release_bus.rsp_seq;
    rsp_desc.route = release_bus.rsp_route;
    rsp_desc.epoch = release_bus.rsp_epoch;
  end

  assign desc_valid = desc_count != '0 || rsp_keep;
  assign desc_head  = desc_count != '0 ? desc_array[desc_read] : rsp_desc;
  assign desc_room  = desc_count + desc_count_t'(rsp_keep) < desc_count_t'(DESC_DEPTH);
  assign desc_take  = start || desc_drop;
  assign desc_pop   = desc_take && desc_count != '0;
  assign desc_push  = rsp_keep && !(desc_count == '0 && desc_take);
  assign desc_write = desc_read + DESC_BITS'(desc_count);

  always_ff @(posedge clk) begin
    if (desc_push) begin
      desc_array[desc_write] <= rsp_desc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_read  <= '0;
      desc_count <= '0;
    end else begin
      if (desc_pop) begin
        desc_read <= desc_read + 1'b1;
      end
      desc_count <= desc_count + desc_count_t'(desc_push) - desc_count_t'(desc_pop);
    end
  end

  // A descriptor meeting a disabled output is freed at once. A real one waits
  // while a discarded response takes the second free write port.
  assign desc_drop = !enabled && desc_valid && (desc_head.fill || (free_room && !rsp_drop));

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  // Once the header of the packet being read has been dropped, its remaining
  // reads carry the junk mark. They take no FIFO space, and the last one still
  // frees the slot when it returns. Junk reads may use only the tags beyond
  // FIFO_DEPTH, so a read with credit never waits for a tag.
  logic              cur_junk;
  slot_t             cur_slot;
  beat_index_t       cur_beat;
  beat_index_t       cur_last_beat;
  logic              cur_is_last;
  logic              credit_one;
  logic              credit_two;
  logic              junk_tag_room;
  tag_count_t        tag_count;
  logic              start_read_valid;
  logic              busy_read_valid;
  logic              read_valid;
  logic              read_taken;
  logic              alloc_beat;
  logic        [4:0] headers_pending;
  read_tag_t         tag_in;

  assign credit_one = fifo_count <= fifo_count_t'(FIFO_DEPTH - 1);
  assign credit_two = fifo_count <= fifo_count_t'(FIFO_DEPTH - 2);
  assign junk_tag_room = tag_count < tag_count_t'(TAG_DEPTH - FIFO_DEPTH);
  assign cur_is_last = cur_beat == cur_last_beat;

  assign start = enabled && desc_valid && !busy && credit_one && (desc_head.fill || free_room);
  assign start_read_valid = start && !desc_head.fill && credit_two;
  assign busy_read_valid = busy && (cur_junk ? junk_tag_room : credit_one);
  assign read_valid = start_read_valid || busy_read_valid;

  assign read.req_valid = read_valid && rst_n;
  assign read.req_slot = busy ? cur_slot : desc_head.slot;
  assign read.req_beat = busy ? cur_beat : '0;
  assign read_taken = read.req_valid && read.req_ready;
  assign alloc_beat = read_taken && !(busy && cur_junk);

  always_comb begin
    tag_in.slot  = read.req_slot;
    tag_in.index = alloc_index + index_t'(start);
    tag_in.last  = busy && cur_is_last;
    tag_in.junk  = busy && cur_junk;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy            <= 1'b0;
      cur_junk        <= 1'b0;
      cur_beat        <= '0;
      headers_pending <= '0;
    end else begin
      if (start) begin
        busy     <= !desc_head.fill;
        cur_junk <= 1'b0;
        cur_beat <= beat_index_t'(read_taken);
      end else if (busy) begin
        if (read_taken) begin
          cur_beat <= cur_beat + 1'b1;
          if (cur_is_last) begin
            busy <= 1'b0;
          end
        end
        if (!enabled && headers_pending != '0) begin
          cur_junk <= 1'b1;
        end
      end
      headers_pending <= headers_pending + 5'(start) - 5'(header_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cur_slot      <= desc_head.slot;
      cur_last_beat <= beat_index_t'((payload_beats(cfg.size_code) >> PAYLOAD_SHIFT) - 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Header rewrite
  // ---------------------------------------------------------------------------
  logic   header_write;
  index_t header_write_index;
  beat_t  header_write_data;

  cpr_egress_header #(
      .INDEX_BITS(INDEX_BITS)
  ) u_header (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_index(alloc_index),
      .start_fill (desc_head.fill),
      .start_slot (desc_head.slot),
      .start_seq  (desc_head.seq),
      .start_route(desc_head.route),
      .start_epoch(desc_head.epoch),
      .size_code  (cfg.size_code),
      .version    (cfg.version),
      .flags_slot (read.flags_slot),
      .flags      (read.flags),
      .write_valid(header_write),
      .write_index(header_write_index),
      .write_data (header_write_data)
  );

  // ---------------------------------------------------------------------------
  // Read tags
  // ---------------------------------------------------------------------------
  read_tag_t                tag_array  [TAG_DEPTH];
  logic      [TAG_BITS-1:0] tag_write;
  logic      [TAG_BITS-1:0] tag_read;
  read_tag_t                tag_head;
  logic                     beat_write;

  assign tag_head   = tag_array[tag_read];
  assign beat_write = read.rsp_valid && !tag_head.junk;

  always_ff @(posedge clk) begin
    if (read_taken) begin
      tag_array[tag_write] <= tag_in;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_write <= '0;
      tag_read  <= '0;
      tag_count <= '0;
    end else begin
      if (read_taken) begin
        tag_write <= tag_write + 1'b1;
      end
      if (read.rsp_valid) begin
        tag_read <= tag_read + 1'b1;
      end
      tag_count <= tag_count + tag_count_t'(read_taken) - tag_count_t'(read.rsp_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot frees
  // ---------------------------------------------------------------------------
  // free_held counts queued frees plus reservations whose free is still to
  // come, so the two pushes of one cycle always find room.
  slot_t                       free_array      [FREE_DEPTH];
  logic        [FREE_BITS-1:0] free_write;
  logic        [FREE_BITS-1:0] free_read;
  free_count_t                 free_count;
  free_count_t                 free_held;
  logic                        push_return;
  logic                        push_other;
  slot_t                       push_other_slot;
  logic                        free_taken;
  logic                        reserve_start;
  logic                        reserve_pick;
  logic                        reserve_drop;
  logic                        release_fill;

  assign push_return     = read.rsp_valid && tag_head.last;
  assign reserve_drop    = desc_drop && !desc_head.fill;
  assign push_other      = (rsp_drop && !release_bus.rsp_fill) || reserve_drop;
  assign push_other_slot = rsp_drop ? release_bus.rsp_slot : desc_head.slot;
  assign reserve_start   = start && !desc_head.fill;
  assign reserve_pick    = pick && !enabled;
  assign release_fill    = rsp_drop && release_bus.rsp_fill;
  assign free_room       = free_held <= free_count_t'(FREE_DEPTH - FREE_MARGIN);

  assign read.free_valid = free_count != '0 && rst_n;
  assign read.free_slot  = free_array[free_read];
  assign free_taken      = read.free_valid && read.free_ready;

  always_ff @(posedge clk) begin
    if (push_return) begin
      free_array[free_write] <= tag_head.slot;
    end
    if (push_other) begin
      free_array[free_write+FREE_BITS'(push_return)] <= push_other_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_write <= '0;
      free_read  <= '0;
      free_count <= '0;
      free_held  <= '0;
    end else begin
      free_write <= free_write + FREE_BITS'(push_return) + FREE_BITS'(push_other);
      if (free_taken) begin
        free_read <= free_read + 1'b1;
      end
      free_count <= free_count + free_count_t'(push_return) + free_count_t'(push_other)
                    - free_count_t'(free_taken);
      free_held  <= free_held + free_count_t'(reserve_start) + free_count_t'(reserve_pick)
                    + free_count_t'(reserve_drop) - free_count_t'(release_fill)
                    - free_count_t'(free_taken);
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  logic       fifo_pop;
  logic       head_ready;
  logic       head_header;
  logic       head_last;
  logic       head_fill;
  size_code_e head_size;
  logic       head_junk;
  beat_t      head_data;
  logic       next_ready;

  cpr_egress_fifo #(
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_header     (start),
      .alloc_header_fill(desc_head.fill),
      .alloc_header_size(cfg.size_code),
      .alloc_beat       (alloc_beat),
      .alloc_beat_last  (tag_in.last),
      .alloc_index      (alloc_index),
      .count            (fifo_count),
      .header_write     (header_write),
      .header_index     (header_write_index),
      .header_data      (header_write_data),
      .beat_write       (beat_write),
      .beat_index       (tag_head.index),
      .beat_data        (read.rsp_data),
      .mark_junk        (!enabled),
      .pop              (fifo_pop),
      .head_ready       (head_ready),
      .head_header      (head_header),
      .head_last        (head_last),
      .head_fill        (head_fill),
      .head_size        (head_size),
      .head_junk        (head_junk),
      .head_data        (head_data),
      .next_ready       (next_ready)
  );

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  // tvalid comes straight from a register. A header is loaded only when it
  // can be presented, so every presented header belongs to a started packet
  // that runs to tlast even if the output is disabled meanwhile.
  out_mode_e   out_mode;
  out_mode_e   next_mode;
  logic        out_valid;
  logic        out_last;
  logic        out_fill_header;
  beat_t       out_data;
  fill_count_t fill_left;
  logic        can_load;
  logic        load;
  logic        load_zero;
  logic        load_last;
  logic        load_fill_header;
  logic        header_drop;

  assign can_load = !out_valid || m_axis_tready;

  always_comb begin
    next_mode        = out_mode;
    fifo_pop         = 1'b0;
    header_pop       = 1'b0;
    header_drop      = 1'b0;
    load             = 1'b0;
    load_zero        = 1'b0;
    load_last        = 1'b0;
    load_fill_header = 1'b0;
    case (out_mode)
      OUT_REAL: begin
        if (can_load && head_ready) begin
          fifo_pop  = 1'b1;
          load      = 1'b1;
          load_last = head_last;
          if (head_last) begin
            next_mode = OUT_IDLE;
          end
        end
      end
      OUT_FILL: begin
        if (can_load) begin
          load      = 1'b1;
          load_zero = 1'b1;
          load_last = fill_left == fill_count_t'(1);
          if (load_last) begin
            next_mode = OUT_IDLE;
          end
        end
      end
      OUT_IDLE, OUT_DROP: begin
        if (head_ready && head_header) begin
          if (head_junk || !enabled) begin
            fifo_pop    = 1'b1;
            header_pop  = 1'b1;
            header_drop = 1'b1;
            next_mode   = head_fill ? OUT_IDLE : OUT_DROP;
          end else if (can_load && (head_fill || next_ready)) begin
            fifo_pop         = 1'b1;
            header_pop       = 1'b1;
            load             = 1'b1;
            load_fill_header = head_fill;
            next_mode        = head_fill ? OUT_FILL : OUT_REAL;
          end
        end else if (head_ready && out_mode == OUT_DROP) begin
          fifo_pop = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_mode        <= OUT_IDLE;
      out_valid       <= 1'b0;
      out_last        <= 1'b0;
      out_fill_header <= 1'b0;
      out_data        <= '0;
      fill_left       <= '0;
    end else begin
      out_mode <= next_mode;
      if (load) begin
        out_valid       <= 1'b1;
        out_last        <= load_last;
        out_fill_header <= load_fill_header;
        out_data        <= load_zero ? '0 : head_data;
      end else if (m_axis_tready) begin
        out_valid <= 1'b0;
      end
      if (load_fill_header) begin
        fill_left <= fill_count_t'(payload_beats(head_size) >> PAYLOAD_SHIFT);
      end else if (load_zero) begin
        fill_left <= fill_left - 1'b1;
      end
    end
  end

  assign m_axis_tvalid = out_valid && rst_n;
  assign m_axis_tdata  = out_data;
  assign m_axis_tlast  = out_last;
  assign m_axis_tkeep  = {KEEP_BITS{rst_n}};

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // Up to three packets can be discarded in one cycle. They are counted out
  // one per cycle from a small backlog.
  logic [DISCARD_BITS-1:0] discard_backlog;
  logic [DISCARD_BITS-1:0] discard_total;
  logic [  STALL_BITS-1:0] stall_run;
  logic                    stalling;

  assign discard_total = discard_backlog + DISCARD_BITS'(rsp_drop) + DISCARD_BITS'(desc_drop)
                         + DISCARD_BITS'(header_drop);
  assign stalling = m_axis_tvalid && !m_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_backlog <= '0;
      stall_run       <= '0;
      events          <= '0;
    end else begin
      discard_backlog  <= discard_total - DISCARD_BITS'(discard_total != '0);
      events.discarded <= discard_total != '0;
      events.fill_sent <= m_axis_tvalid && m_axis_tready && out_fill_header;
      events.stalled   <= stalling && stall_run >= STALL_BITS'(cfg.stall_limit);
      if (!stalling) begin
        stall_run <= '0;
      end else if (stall_run != '1) begin
        stall_run <= stall_run + 1'b1;
      end
    end
  end

endmodule
