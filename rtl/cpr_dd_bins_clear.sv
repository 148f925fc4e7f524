// =============================================================================
// cpr_dd_bins_clear.sv : store writes, slot clears and skip point
// =============================================================================

module cpr_dd_bins_clear
  import cpr_dd_pkg::*;
#(
    parameter int CHANNELS     = 256,
    parameter int BANKS        = 32,
    parameter int RING_BINS    = 512,
    parameter int ADDRESS_BITS = 12,
    parameter int ID_BITS      = 2,
    parameter int PENDING      = 4,
    parameter int REACH        = 8
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    // Slot needed by a verdict's first write
    input logic claim_valid,
    input seq_t claim_bin,

    // Window step of one verdict
    input logic             step_valid,
    input logic             step_start,
    input seq_t             step_origin,
    input seq_t             step_first,
    input logic [REACH-1:0] step_closed,
    input logic [REACH-1:0] step_incomplete,
    input seq_t             step_newest,

    // Never-opened bins closed by a push
    input logic gap_valid,
    input seq_t gap_first,
    input seq_t gap_last,
    input logic gap_split,
    input seq_t gap_boundary,
    input logic gap_active_incomplete,
    input logic gap_shadow_incomplete,

    // Packet written into the store
    input  logic               apply_valid,
    input  seq_t               apply_bin,
    input  logic               apply_first,
    input  logic               apply_row,
    input  logic [ID_BITS-1:0] apply_id,
    output logic [ID_BITS-1:0] free_id,
    output logic               pending_full,

    input logic                         row_valid,
    input logic   [        ID_BITS-1:0] row_id,
    input logic   [   ADDRESS_BITS-1:0] row_address,
    input logic   [  $clog2(BANKS)-1:0] row_offset,
    input logic   [PACKET_CHANNELS-1:0] row_lanes,
    input value_t [PACKET_CHANNELS-1:0] row_values,

    cpr_dd_store_if.binning store,

    output logic walk_valid,
    output seq_t walk_bin,
    output logic walk_incomplete,
    output seq_t cleared,
    output logic skip_request,
    output seq_t skip_floor,
    input  seq_t reader
);

  localparam int GROUPS = CHANNELS / BANKS;
  localparam int GROUP_INDEX_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int SLOT_BITS = $clog2(RING_BINS);
  localparam int BANK_BITS = $clog2(BANKS);
  localparam int ROW_BITS = ID_BITS + ADDRESS_BITS + BANK_BITS + PACKET_CHANNELS
                          + PACKET_CHANNELS * VALUE_BITS;
  localparam int ZERO_BITS = SEQ_BITS + ID_BITS;
  localparam int FIFO_COUNT_BITS = $clog2(PENDING + 1);
  // Bins from newest - LIVE_BINS + 1 on can still be walked. Their slots
  // differ from those of the open bins.
  localparam int LIVE_BINS = RING_BINS - OPEN_BINS;

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [RING_BINS-1:0] ring_t;
  typedef logic [GROUP_INDEX_BITS-1:0] group_t;
  typedef logic [ID_BITS-1:0] id_t;

  // Slots first .. first + count - 1 modulo RING_BINS
  function automatic ring_t ring_range(input slot_t first, input logic [SLOT_BITS:0] count);
    int    stop;
    ring_t from_first;
    ring_t below_stop;
    stop = int'(first) + int'(count);
    for (int slot = 0; slot < RING_BINS; slot++) begin
      from_first[slot] = (slot >= int'(first));
      below_stop[slot] = (stop > RING_BINS) ? (slot < stop - RING_BINS) : (slot < stop);
    end
    if (int'(count) >= RING_BINS) begin
      return '1;
    end else if (stop <= RING_BINS) begin
      return from_first & below_stop;
    end else begin
      return from_first | below_stop;
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // a slot is the bin's low bits
  function automatic slot_t slot_of(input seq_t bin);
    return slot_t'(bin);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Packets in flight
  // ---------------------------------------------------------------------------
  // An entry lives from the verdict to the packet's last store write, so that
  // the walker passes a written bin only once its writes are in the store.
  logic  [PENDING-1:0] entry_valid_q;
  logic  [PENDING-1:0] entry_zero_q;
  logic  [PENDING-1:0] entry_row_q;
  slot_t [PENDING-1:0] entry_slot_q;

  logic                allocate;
  logic                row_go;
  logic                zero_go;
  logic                zero_done;
  id_t                 row_head_id;
  id_t                 zero_head_id;

  always_comb begin
    free_id = '0;
    for (int entry = PENDING - 1; entry >= 0; entry--) begin
      if (!entry_valid_q[entry]) begin
        free_id = id_t'(entry);
      end
    end
  end

  assign pending_full = &entry_valid_q;
  assign allocate     = apply_valid && (apply_first || apply_row) && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      entry_valid_q <= '0;
      entry_zero_q  <= '0;
      entry_row_q   <= '0;
    end else begin
      if (row_go) begin
        entry_valid_q[row_head_id] <= 1'b0;
        entry_row_q[row_head_id]   <= 1'b0;
      end
      if (zero_done) begin
        entry_zero_q[zero_head_id] <= 1'b0;
        if (!entry_row_q[zero_head_id]) begin
          entry_valid_q[zero_head_id] <= 1'b0;
        end
      end
      if (allocate) begin
        entry_valid_q[apply_id] <= 1'b1;
        entry_zero_q[apply_id]  <= apply_first;
        entry_row_q[apply_id]   <= apply_row;
        entry_slot_q[apply_id]  <= slot_of(apply_bin);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write queues
  // ---------------------------------------------------------------------------
  // A restart flushes both queues: their packets belong to discarded bins.
  logic                         queue_rst_n;
  logic                         zero_valid;
  logic   [      ZERO_BITS-1:0] zero_data;
  seq_t                         zero_bin;
  logic   [FIFO_COUNT_BITS-1:0] zero_count;
  logic                         row_head_valid;
  logic   [       ROW_BITS-1:0] row_data;
  logic   [FIFO_COUNT_BITS-1:0] row_count;
  logic   [   ADDRESS_BITS-1:0] row_head_address;
  logic   [      BANK_BITS-1:0] row_head_offset;
  logic   [PACKET_CHANNELS-1:0] row_head_lanes;
  value_t [PACKET_CHANNELS-1:0] row_head_values;

  assign queue_rst_n = rst_n && !restart;

  cpr_fifo #(
      .WIDTH(ZERO_BITS),
      .DEPTH(PENDING)
  ) u_zero_queue (
      .clk      (clk),
      .rst_n    (queue_rst_n),
      .push     (apply_valid && apply_first && !restart),
      .push_data({apply_bin, apply_id}),
      .pop      (zero_done),
      .pop_valid(zero_valid),
      .pop_data (zero_data),
      .count    (zero_count)
  );

  assign {zero_bin, zero_head_id} = zero_data;

  cpr_fifo #(
      .WIDTH(ROW_BITS),
      .DEPTH(PENDING)
  ) u_row_queue (
      .clk      (clk),
      .rst_n    (queue_rst_n),
      .push     (row_valid && !restart),
      .push_data({row_id, row_address, row_offset, row_lanes, row_values}),
      .pop      (row_go),
      .pop_valid(row_head_valid),
      .pop_data (row_data),
      .count    (row_count)
  );

  assign {row_head_id, row_head_address, row_head_offset, row_head_lanes, row_head_values} = row_data;

  // ---------------------------------------------------------------------------
  // Skip point
  // ---------------------------------------------------------------------------
  // The slot of bin n is written only once d(reader, n - W) > 0, so that no
  // output still to be read needs the bin n - W that it holds.
  function automatic logic reader_past(input seq_t bin);
    return seq_diff(reader, bin - seq_t'(RING_BINS)) > 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Walker state
  // ---------------------------------------------------------------------------
  logic   running_q;
  seq_t   newest_q;
  seq_t   walk_q;
  seq_t   cleared_q;
  group_t clear_row_q;
  logic   jump_wait_q;
  seq_t   jump_floor_q;
  ring_t  written_q;
  ring_t  incomplete_q;

  seq_t   newest_next;
  seq_t   live_floor;
  logic   jump;
  slot_t  walk_slot;
  logic   walk_closed;
  logic   walk_written;
  logic   slot_busy;
  logic   walk_permit;
  logic   walk_clear;
  logic   walk_go;
  logic   walk_pass;

  assign newest_next = step_valid ? step_newest : newest_q;
  assign live_floor = newest_next - seq_t'(LIVE_BINS - 1);
  assign jump = running_q && !step_start && (seq_diff(live_floor, walk_q) > 0);

  assign walk_slot = slot_of(walk_q);
  assign walk_closed = running_q && !jump && !jump_wait_q && (seq_diff(newest_q, walk_q) >= 0);
  assign walk_written = written_q[walk_slot];
  assign walk_permit = reader_past(walk_q);
  assign walk_clear = walk_closed && !walk_written;

  always_comb begin
    slot_busy = 1'b0;
    for (int entry = 0; entry < PENDING; entry++) begin
      if (entry_valid_q[entry] && (entry_slot_q[entry] == walk_slot)) begin
        slot_busy = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Store write port
  // ---------------------------------------------------------------------------
  // Packet rows first, then first-write clears, then the walker in the cycles
  // left. A row waits for the clear of its own bin. The walker never clears
  // an open bin's slot, because it stays within LIVE_BINS of newest.
  group_t zero_row_q;

  assign row_go = row_head_valid && !entry_zero_q[row_head_id] && !restart;
  assign zero_go = !row_go && zero_valid && reader_past(zero_bin) && !restart;
  assign zero_done = zero_go && (zero_row_q == group_t'(GROUPS - 1));
  assign walk_go = !row_go && !zero_go && walk_clear && walk_permit && !restart;
  assign walk_pass = !restart && walk_closed
                  && (walk_written ? !slot_busy : (walk_go && clear_row_q == group_t'(GROUPS - 1)));

  logic [BANKS*VALUE_BITS-1:0] row_wide;
  logic [           BANKS-1:0] row_mask;

  assign row_wide = (BANKS * VALUE_BITS)'(row_head_values) << (VALUE_BITS * row_head_offset);
  assign row_mask = BANKS'(row_head_lanes) << row_head_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store.write <= 1'b0;
      zero_row_q  <= '0;
    end else begin
      store.write <= row_go || zero_go || walk_go;
      if (restart) begin
        zero_row_q <= '0;
      end else if (zero_go) begin
        zero_row_q <= zero_row_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_go) begin
      store.write_address <= row_head_address;
      store.write_mask    <= row_mask;
      store.write_data    <= row_wide;
    end else begin
      store.write_address <= zero_go ? ADDRESS_BITS'({slot_of(
          zero_bin
      ), zero_row_q}) : ADDRESS_BITS'({walk_slot, clear_row_q});
      store.write_mask <= '1;
      store.write_data <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Walker
  // ---------------------------------------------------------------------------
  // Closed bins are passed in order from 'cleared'. A written bin is already
  // clean, an unwritten one is cleared row by row in free write cycles. When
  // newest runs LIVE_BINS ahead, the walker jumps and forgets the written
  // marks of the bins it leaves, and 'cleared' follows once the sweep's
  // reader has passed the jump, since those bins were never cleared.
  ring_t jump_mask;
  ring_t gap_mask;
  ring_t gap_shadow_mask;
  seq_t  gap_live_first;
  seq_t  gap_shadow_first;
  seq_t  jump_length;

  assign jump_length = live_floor - walk_q;
  assign jump_mask = ring_range(
      slot_of(
          walk_q
      ),
      (jump_length >= seq_t'(RING_BINS)) ? (SLOT_BITS + 1)'(RING_BINS) : (SLOT_BITS + 1)'(jump_length)
  );

  // Only the gap's last LIVE_BINS bins are kept, the others are left behind
  assign gap_live_first = (seq_diff(
      gap_last, gap_first
  ) >= LIVE_BINS) ? gap_last - seq_t'(LIVE_BINS - 1) : gap_first;
  assign gap_shadow_first = (seq_diff(
      gap_boundary, gap_live_first
  ) > 0) ? gap_boundary : gap_live_first;
  assign gap_mask = ring_range(
      slot_of(gap_live_first), (SLOT_BITS + 1)'(gap_last - gap_live_first + 1)
  );
  assign gap_shadow_mask = (!gap_split || seq_diff(
      gap_shadow_first, gap_last
  ) > 0) ? '0 : ring_range(
      slot_of(gap_shadow_first), (SLOT_BITS + 1)'(gap_last - gap_shadow_first + 1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      written_q <= '0;
    end else begin
      if (jump) begin
        written_q <= written_q & ~jump_mask;
      end else if (walk_pass) begin
        written_q[walk_slot] <= 1'b0;
      end
      if (apply_valid && apply_first) begin
        written_q[slot_of(apply_bin)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gap_valid) begin
      for (int slot = 0; slot < RING_BINS; slot++) begin
        if (gap_mask[slot]) begin
          incomplete_q[slot] <= gap_shadow_mask[slot] ? gap_shadow_incomplete
                                                      : gap_active_incomplete;
        end
      end
    end
    if (step_valid) begin
      for (int offset = 0; offset < REACH; offset++) begin
        if (step_closed[offset]) begin
          incomplete_q[slot_of(step_first+seq_t'(offset))] <= step_incomplete[offset];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      running_q   <= 1'b0;
      clear_row_q <= '0;
      jump_wait_q <= 1'b0;
      walk_valid  <= 1'b0;
    end else begin
      walk_valid <= walk_pass;
      if (step_valid) begin
        newest_q <= step_newest;
      end
      if (step_valid && step_start) begin
        running_q   <= 1'b1;
        walk_q      <= step_origin;
        cleared_q   <= step_origin;
        clear_row_q <= '0;
        jump_wait_q <= 1'b0;
      end else if (jump) begin
        walk_q       <= live_floor;
        clear_row_q  <= '0;
        jump_wait_q  <= 1'b1;
        jump_floor_q <= live_floor;
      end else if (jump_wait_q) begin
        if (seq_diff(reader, jump_floor_q) >= 0) begin
          jump_wait_q <= 1'b0;
          cleared_q   <= walk_q;
        end
      end else if (walk_pass) begin
        walk_q      <= walk_q + 1'b1;
        cleared_q   <= walk_q + 1'b1;
        clear_row_q <= '0;
      end else if (walk_go) begin
        clear_row_q <= clear_row_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_pass) begin
      walk_bin        <= walk_q;
      walk_incomplete <= incomplete_q[walk_slot];
    end
  end

  assign cleared = cleared_q;

  // ---------------------------------------------------------------------------
  // Skip request
  // ---------------------------------------------------------------------------
  // The floor is the newest that any slot user has needed so far, and the
  // request stands while the reader is behind it. A first write claims its
  // floor at the verdict, so the skip is taken while earlier packets still
  // hold the write port. At one bin per packet the port has no cycle to spare
  // for a skip round trip at the head of the clear queue.
  logic floor_valid_q;
  seq_t floor_q;
  seq_t claim_floor;
  logic demand;
  seq_t demand_floor;

  assign claim_floor = claim_bin - seq_t'(RING_BINS - 1);

  always_comb begin
    demand = 1'b1;
    if (claim_valid && !(jump && seq_diff(live_floor, claim_floor) > 0)) begin
      demand_floor = claim_floor;
    end else if (jump) begin
      demand_floor = live_floor;
    end else if (walk_clear && !walk_permit) begin
      demand_floor = walk_q - seq_t'(RING_BINS - 1);
    end else if (zero_valid && !reader_past(zero_bin)) begin
      demand_floor = zero_bin - seq_t'(RING_BINS - 1);
    end else begin
      demand       = 1'b0;
      demand_floor = floor_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      floor_valid_q <= 1'b0;
      floor_q       <= '0;
    end else if (demand && (!floor_valid_q || seq_diff(demand_floor, floor_q) > 0)) begin
      floor_valid_q <= 1'b1;
      floor_q       <= demand_floor;
    end
  end

  assign skip_request = running_q && floor_valid_q && (seq_diff(floor_q, reader) > 0);
  assign skip_floor   = floor_q;

  // Observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIFO_COUNT_BITS-1:0] zero_queue_count;
  logic [FIFO_COUNT_BITS-1:0] row_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign zero_queue_count = zero_count;
  assign row_queue_count  = row_count;

endmodule
