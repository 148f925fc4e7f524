// =============================================================================
// cpr_dd_bins.sv : packet verdicts, bin window and closing
// =============================================================================

module cpr_dd_bins
  import cpr_dd_pkg::*;
#(
    parameter int CHANNELS  = 256,
    parameter int BANKS     = 32,
    parameter int RING_BINS = 512
) (
    input  logic                    clk,
    input  logic                    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only enable, layout and the normalization
    input  config_t                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    restart,
           cpr_dd_packet_if.binning packets,
           cpr_dd_gain_if.binning   gains,
           cpr_dd_commit_if.binning commit,
           cpr_dd_store_if.binning  store,
           cpr_dd_window_if.binning window,
           cpr_dd_mean_if.binning   means,
    output events_t                 events,
    output logic                    disabled_verdict
);

  localparam int GROUPS = CHANNELS / BANKS;
  localparam int ADDRESS_BITS = $clog2(RING_BINS * GROUPS);
  localparam int BANK_BITS = $clog2(BANKS);
  localparam int BLOCKS = CHANNELS / PACKET_CHANNELS;
  localparam int BLOCK_BITS = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;
  localparam int LANE_BITS = $clog2(PACKET_CHANNELS);
  localparam int ENTRY_BITS = $clog2(OPEN_BINS);
  localparam int COUNT_BITS = EXPECT_BITS;
  localparam int REACH = 2 * OPEN_BINS;
  // Packets between their verdict and their last store write
  localparam int PENDING = 4;
  localparam int ID_BITS = $clog2(PENDING);
  localparam int OPEN_MISSING_BITS = EXPECT_BITS + ENTRY_BITS;
  localparam int GAP_PRODUCT_BITS = SEQ_BITS + EXPECT_BITS + 1;
  localparam int QUEUE_COUNT_BITS = $clog2(VERDICT_DEPTH + 1);
  // Queued packets, the head and one handed over at the restart edge
  localparam int STALE_BITS = $clog2(VERDICT_DEPTH + 3);

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [ENTRY_BITS-1:0] entry_t;
  typedef logic [ID_BITS-1:0] id_t;
  typedef logic [CHANNELS-1:0] channels_t;

  typedef struct packed {
    seq_t                         seq;
    logic                         fill;
    logic [7:0]                   base;
    logic                         copy;
    logic                         counted;
    power_t [PACKET_CHANNELS-1:0] power;
    logic [PACKET_CHANNELS-1:0]   saturated;
  } packet_t;

  // ---------------------------------------------------------------------------
  // Verdict queue
  // ---------------------------------------------------------------------------
  packet_t                        queue_in;
  packet_t                        queue_out;
  logic                           queue_valid;
  logic    [QUEUE_COUNT_BITS-1:0] queue_count;
  logic                           load;
  logic                           judge;
  logic                           stale;
  logic                           live;
  logic    [      STALE_BITS-1:0] stale_q;
  logic                           head_valid_q;
  packet_t                        head_q;
  logic                           norm_busy;
  logic                           pending_full;
  id_t                            free_id;

  // Normalized rows
  logic                           row_valid;
  id_t                            row_id;
  logic    [    ADDRESS_BITS-1:0] row_address;
  logic    [       BANK_BITS-1:0] row_offset;
  logic    [ PACKET_CHANNELS-1:0] row_lanes;
  value_t  [ PACKET_CHANNELS-1:0] row_values;
  logic                           value_saturated;

  assign queue_in = '{
          seq: packets.seq,
          fill: packets.fill,
          base: packets.base,
          copy: packets.copy,
          counted: packets.counted,
          power: packets.power,
          saturated: packets.saturated
      };

  cpr_fifo #(
      .WIDTH($bits(packet_t)),
      .DEPTH(VERDICT_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (packets.valid),
      .push_data(queue_in),
      .pop      (load),
      .pop_valid(queue_valid),
      .pop_data (queue_out),
      .count    (queue_count)
  );

  // A packet queued behind a push sees the pushed window at its own verdict,
  // so one of a bin that the push closed is late and never written.
  // A packet is loaded in one cycle and judged in a later one, at most one
  // verdict every two cycles. A verdict waits for the normalizer and for a
  // free in-flight entry, unless it is stale, and never shares its edge with
  // a restart.
  assign load  = !head_valid_q && queue_valid;
  assign judge = head_valid_q && !restart && (stale || (!norm_busy && !pending_full));

  // Packets looked up before a restart are judged disabled. They are the head,
  // the queue and a packet handed over at the restart edge, all ahead of any
  // packet of the new time base.
  assign stale = (stale_q != '0);
  assign live  = cfg.enable && !stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else if (restart) begin
      stale_q <= STALE_BITS'(queue_count) + STALE_BITS'(head_valid_q) + STALE_BITS'(packets.valid);
    end else if (judge && stale) begin
      stale_q <= stale_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (load) begin
      head_valid_q <= 1'b1;
    end else if (judge) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      head_q <= queue_out;
    end
  end

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // Open bin t sits in entry t mod OPEN_BINS, so a close clears one entry and
  // nothing moves.
  logic                        running_q;
  seq_t                        origin_q;
  seq_t                        newest_q;
  count_t      [OPEN_BINS-1:0] count_q;
  channels_t   [OPEN_BINS-1:0] written_q;

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  seq_t                        base_newest;
  count_t      [OPEN_BINS-1:0] base_count;
  channels_t   [OPEN_BINS-1:0] base_written;
  logic signed [ SEQ_BITS-1:0] distance;
  logic                        late;
  logic                        push;
  logic                        gap;
  seq_t                        from_boundary;

  assign base_newest = running_q ? newest_q : head_q.seq - 1'b1;
  assign distance    = seq_diff(head_q.seq, base_newest);
  assign late        = (distance <= 0);
  assign push        = (distance > OPEN_BINS);
  assign gap         = (distance > 2 * OPEN_BINS);

  for (genvar entry = 0; entry < OPEN_BINS; entry++) begin : g_base
    assign base_count[entry]   = running_q ? count_q[entry] : '0;
    assign base_written[entry] = running_q ? written_q[entry] : '0;
  end

  // Offset i is bin base_newest + 1 + i
  assign from_boundary = base_newest - commit.boundary;

  // A push of at most 2 * OPEN_BINS keeps some open bins, which may then close
  // by EXPECT, so the cascade looks at twice the open bins.
  entry_t [REACH-1:0] offset_entry;
  count_t [REACH-1:0] offset_count;
  count_t [REACH-1:0] offset_expect;
  logic   [REACH-1:0] offset_short;
  logic   [REACH-1:0] push_close;

  for (genvar offset = 0; offset < REACH; offset++) begin : g_offset
    seq_t past_boundary;
    logic ahead;

    assign offset_entry[offset] = entry_t'(base_newest + seq_t'(offset + 1));
    assign offset_count[offset] = (offset < OPEN_BINS) ? base_count[offset_entry[offset]] : '0;
    assign past_boundary = from_boundary + seq_t'(offset + 1);
    assign ahead = !past_boundary[SEQ_BITS-1];
    assign offset_expect[offset] = (commit.map_pending && ahead) ? commit.expect_shadow
                                                                 : commit.expect_active;
    assign offset_short[offset] = offset_count[offset] < offset_expect[offset];
    assign push_close[offset] = (offset < OPEN_BINS) && push && (distance > OPEN_BINS + offset);
  end

  // Duplicate test on the written bits of bin n
  entry_t                          packet_entry;
  logic      [      LANE_BITS-1:0] packet_lane;
  logic      [     BLOCK_BITS-1:0] packet_block;
  logic      [PACKET_CHANNELS-1:0] packet_mask;
  channels_t                       packet_written;
  channels_t                       packet_channels;
  count_t                          packet_count;
  logic                            duplicate;
  logic                            apply;
  logic                            taken;
  logic                            first;
  logic                            claim;

  assign packet_entry = entry_t'(head_q.seq);
  assign packet_lane = LANE_BITS'(head_q.base);
  assign packet_block = BLOCK_BITS'(head_q.base >> LANE_BITS);
  assign packet_mask = PACKET_CHANNELS'(((1 << (1 << cfg.channels_log2)) - 1) << packet_lane);
  assign packet_written = push ? '0 : base_written[packet_entry];
  assign packet_channels = channels_t'(packet_mask) << (PACKET_CHANNELS * packet_block);
  assign packet_count = push ? '0 : base_count[packet_entry];
  assign duplicate = |(packet_written & packet_channels);
  assign apply = live && !late && !duplicate;
  assign taken = apply && !head_q.fill;
  assign first = (packet_count == '0);
  assign claim = judge && apply && first;

  // Closing by EXPECT after the packet, oldest bin first
  logic [REACH-1:0] cascade;
  seq_t             newest_next;

  always_comb begin
    logic   complete;
    count_t count_after;
    complete = apply;
    newest_next = push ? head_q.seq - seq_t'(OPEN_BINS) : base_newest;
    for (int offset = 0; offset < REACH; offset++) begin
      count_after = offset_count[offset];
      if (distance == offset + 1 && count_after != '1) begin
        count_after = count_after + 1'b1;
      end
      cascade[offset] = 1'b0;
      if (!push_close[offset]) begin
        complete = complete && (count_after != '0) && (count_after >= offset_expect[offset]);
        cascade[offset] = complete;
        if (complete) begin
          newest_next = base_newest + seq_t'(offset + 1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window update
  // ---------------------------------------------------------------------------
  logic [OPEN_BINS-1:0] discard_used;

  for (genvar entry = 0; entry < OPEN_BINS; entry++) begin : g_discard
    assign discard_used[entry] = running_q && (count_q[entry] != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      running_q <= 1'b0;
      count_q   <= '0;
      written_q <= '0;
    end else if (judge && live) begin
      running_q <= 1'b1;
      if (!running_q) begin
        origin_q <= head_q.seq;
      end
      newest_q <= newest_next;
      for (int entry = 0; entry < OPEN_BINS; entry++) begin
        count_t    entry_count;
        channels_t entry_written;
        entry_count   = base_count[entry];
        entry_written = base_written[entry];
        for (int offset = 0; offset < REACH; offset++) begin
          if (push_close[offset] && offset_entry[offset] == entry_t'(entry)) begin
            entry_count   = '0;
            entry_written = '0;
          end
        end
        if (apply && packet_entry == entry_t'(entry)) begin
          entry_count   = (packet_count == '1) ? packet_count : packet_count + 1'b1;
          entry_written = packet_written | packet_channels;
        end
        for (int offset = 0; offset < REACH; offset++) begin
          if (cascade[offset] && offset_entry[offset] == entry_t'(entry)) begin
            entry_count   = '0;
            entry_written = '0;
          end
        end
        count_q[entry]   <= entry_count;
        written_q[entry] <= entry_written;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic [OPEN_MISSING_BITS-1:0] open_missing;

  always_comb begin
    open_missing = '0;
    for (int offset = 0; offset < REACH; offset++) begin
      if (push_close[offset] && offset_short[offset]) begin
        open_missing = open_missing
                     + OPEN_MISSING_BITS'(offset_expect[offset] - offset_count[offset]);
      end
    end
  end

  logic                         taken_q;
  logic                         fill_q;
  logic                         late_q;
  logic                         duplicate_q;
  logic                         disabled_q;
  logic [OPEN_MISSING_BITS-1:0] open_missing_q;
  logic [         ENTRY_BITS:0] discarded_q;
  logic                         release_q;
  logic                         release_copy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q        <= 1'b0;
      fill_q         <= 1'b0;
      late_q         <= 1'b0;
      duplicate_q    <= 1'b0;
      disabled_q     <= 1'b0;
      open_missing_q <= '0;
      discarded_q    <= '0;
      release_q      <= 1'b0;
    end else begin
      taken_q        <= judge && taken;
      fill_q         <= judge && apply && head_q.fill;
      late_q         <= judge && live && late;
      duplicate_q    <= judge && live && !late && duplicate;
      disabled_q     <= judge && !live;
      open_missing_q <= judge && live ? open_missing : '0;
      discarded_q    <= restart ? (ENTRY_BITS + 1)'($countones(discard_used)) : '0;
      release_q      <= judge && !taken && head_q.counted;
    end
    release_copy_q <= head_q.copy;
  end

  // ---------------------------------------------------------------------------
  // Missing packets of never-opened bins
  // ---------------------------------------------------------------------------
  // A push's never-opened bins count EXPECT each, split at the boundary while
  // a commit is armed. One 32 x 11 multiplier takes the two parts in turn.
  // A push two cycles after another restarts it before the first push's
  // second part is added, and the first push's count is lost. Verdicts come
  // that close only after a fill, with a packet already waiting in the
  // verdict queue.
  logic                               gap_request_q;
  seq_t                               gap_length_q;
  logic signed [        SEQ_BITS-1:0] gap_from_boundary_q;
  logic                               gap_split_q;
  seq_t                               gap_boundary_q;
  count_t                             gap_expect_active_q;
  count_t                             gap_expect_shadow_q;

  logic                               gap_phase_q;
  logic                               gap_busy_q;
  seq_t                               gap_before_q;
  seq_t                               gap_after_q;
  count_t                             gap_active_q;
  count_t                             gap_shadow_q;
  logic        [GAP_PRODUCT_BITS-1:0] gap_sum_q;
  logic                               gap_done_q;
  seq_t                               gap_after;
  logic        [GAP_PRODUCT_BITS-1:0] gap_product;
  logic        [GAP_PRODUCT_BITS-1:0] gap_total;

  always_comb begin
    if (!gap_split_q || gap_from_boundary_q >= signed'(gap_length_q)) begin
      gap_after = '0;
    end else if (gap_from_boundary_q <= 0) begin
      gap_after = gap_length_q;
    end else begin
      gap_after = gap_length_q - seq_t'(gap_from_boundary_q);
    end
  end

  assign gap_product = GAP_PRODUCT_BITS'(gap_phase_q ? gap_after_q : gap_before_q)
                     * GAP_PRODUCT_BITS'(gap_phase_q ? gap_shadow_q : gap_active_q);
  assign gap_total = gap_sum_q + gap_product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_request_q <= 1'b0;
      gap_busy_q    <= 1'b0;
      gap_phase_q   <= 1'b0;
      gap_done_q    <= 1'b0;
    end else begin
      gap_request_q <= judge && live && push && gap;
      gap_done_q    <= gap_busy_q && gap_phase_q;
      if (gap_request_q) begin
        gap_busy_q  <= 1'b1;
        gap_phase_q <= 1'b0;
      end else if (gap_busy_q) begin
        gap_busy_q  <= !gap_phase_q;
        gap_phase_q <= !gap_phase_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    gap_length_q        <= seq_t'(distance) - seq_t'(2 * OPEN_BINS);
    gap_from_boundary_q <= seq_diff(commit.boundary, base_newest + seq_t'(OPEN_BINS + 1));
    gap_split_q         <= commit.map_pending;
    gap_boundary_q      <= commit.boundary;
    gap_expect_active_q <= commit.expect_active;
    gap_expect_shadow_q <= commit.expect_shadow;
    if (gap_request_q) begin
      gap_before_q <= gap_length_q - gap_after;
      gap_after_q  <= gap_after;
      gap_active_q <= gap_expect_active_q;
      gap_shadow_q <= gap_expect_shadow_q;
      gap_sum_q    <= '0;
    end else if (gap_busy_q) begin
      gap_sum_q <= gap_total;
    end
  end

  // Missing counts leave saturated to 32 bits
  logic [GAP_PRODUCT_BITS-1:0] missing_sum;

  assign missing_sum = (gap_done_q ? gap_sum_q : '0) + GAP_PRODUCT_BITS'(open_missing_q);

  always_comb begin
    events = '0;
    events.taken = taken_q;
    events.fill = fill_q;
    events.late = late_q;
    events.duplicate = duplicate_q;
    events.missing        = (missing_sum > GAP_PRODUCT_BITS'(32'hFFFF_FFFF)) ? 32'hFFFF_FFFF
                                                                            : 32'(missing_sum);
    events.saturated = 4'(value_saturated);
    events.discarded_bins = discarded_q;
  end

  assign disabled_verdict = disabled_q;

  // ---------------------------------------------------------------------------
  // Hand-over to the normalizer and the store writer
  // ---------------------------------------------------------------------------
  logic                job_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the fill flag stays behind
  packet_t             job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  log2_t               job_channels_log2_q;
  id_t                 job_id_q;

  logic                step_valid_q;
  logic                step_start_q;
  seq_t                step_first_q;
  logic    [REACH-1:0] step_closed_q;
  logic    [REACH-1:0] step_incomplete_q;
  seq_t                step_newest_q;
  logic                gap_valid_q;
  seq_t                gap_first_q;
  logic                gap_active_incomplete_q;
  logic                gap_shadow_incomplete_q;
  logic                apply_valid_q;
  logic                apply_first_q;
  logic                apply_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_q   <= 1'b0;
      step_valid_q  <= 1'b0;
      gap_valid_q   <= 1'b0;
      apply_valid_q <= 1'b0;
    end else begin
      job_valid_q   <= judge && taken;
      step_valid_q  <= judge && live;
      gap_valid_q   <= judge && live && push && gap;
      apply_valid_q <= judge && apply;
    end
  end

  always_ff @(posedge clk) begin
    if (judge) begin
      job_q                   <= head_q;
      job_channels_log2_q     <= cfg.channels_log2;
      job_id_q                <= free_id;
      step_start_q            <= !running_q;
      step_first_q            <= base_newest + 1'b1;
      step_closed_q           <= push_close | cascade;
      step_incomplete_q       <= push_close & offset_short;
      step_newest_q           <= newest_next;
      gap_first_q             <= base_newest + seq_t'(OPEN_BINS + 1);
      gap_active_incomplete_q <= (commit.expect_active != '0);
      gap_shadow_incomplete_q <= (commit.expect_shadow != '0);
      apply_first_q           <= first;
      apply_row_q             <= taken;
    end
  end

  // ---------------------------------------------------------------------------
  // Normalizer
  // ---------------------------------------------------------------------------
  cpr_dd_bins_norm #(
      .CHANNELS    (CHANNELS),
      .BANKS       (BANKS),
      .RING_BINS   (RING_BINS),
      .ADDRESS_BITS(ADDRESS_BITS),
      .ID_BITS     (ID_BITS)
  ) u_norm (
      .clk                  (clk),
      .rst_n                (rst_n),
      .restart              (restart),
      .norm_shift           (cfg.norm_shift),
      .mean_rate            (cfg.mean_rate),
      .arm                  (commit.arm),
      .map_pending          (commit.map_pending),
      .boundary             (commit.boundary),
      .job_valid            (job_valid_q),
      .job_bin              (job_q.seq),
      .job_base             (job_q.base),
      .job_channels_log2    (job_channels_log2_q),
      .job_power            (job_q.power),
      .job_saturated        (job_q.saturated),
      .job_copy             (job_q.copy),
      .job_counted          (job_q.counted),
      .job_id               (job_id_q),
      .busy                 (norm_busy),
      .verdict_release_valid(release_q),
      .verdict_release_copy (release_copy_q),
      .gains                (gains),
      .means                (means),
      .row_valid            (row_valid),
      .row_id               (row_id),
      .row_address          (row_address),
      .row_offset           (row_offset),
      .row_lanes            (row_lanes),
      .row_values           (row_values),
      .saturated            (value_saturated)
  );

  // ---------------------------------------------------------------------------
  // Store writes and walker
  // ---------------------------------------------------------------------------
  cpr_dd_bins_clear #(
      .CHANNELS    (CHANNELS),
      .BANKS       (BANKS),
      .RING_BINS   (RING_BINS),
      .ADDRESS_BITS(ADDRESS_BITS),
      .ID_BITS     (ID_BITS),
      .PENDING     (PENDING),
      .REACH       (REACH)
  ) u_clear (
      .clk                  (clk),
      .rst_n                (rst_n),
      .restart              (restart),
      .claim_valid          (claim),
      .claim_bin            (head_q.seq),
      .step_valid           (step_valid_q),
      .step_start           (step_start_q),
      .step_origin          (job_q.seq),
      .step_first           (step_first_q),
      .step_closed          (step_closed_q),
      .step_incomplete      (step_incomplete_q),
      .step_newest          (step_newest_q),
      .gap_valid            (gap_valid_q),
      .gap_first            (gap_first_q),
      .gap_last             (step_newest_q),
      .gap_split            (gap_split_q),
      .gap_boundary         (gap_boundary_q),
      .gap_active_incomplete(gap_active_incomplete_q),
      .gap_shadow_incomplete(gap_shadow_incomplete_q),
      .apply_valid          (apply_valid_q),
      .apply_bin            (job_q.seq),
      .apply_first          (apply_first_q),
      .apply_row            (apply_row_q),
      .apply_id             (job_id_q),
      .free_id              (free_id),
      .pending_full         (pending_full),
      .row_valid            (row_valid),
      .row_id               (row_id),
      .row_address          (row_address),
      .row_offset           (row_offset),
      .row_lanes            (row_lanes),
      .row_values           (row_values),
      .store                (store),
      .walk_valid           (window.walk_valid),
      .walk_bin             (window.walk_bin),
      .walk_incomplete      (window.walk_incomplete),
      .cleared              (window.cleared),
      .skip_request         (window.skip_request),
      .skip_floor           (window.skip_floor),
      .reader               (window.reader)
  );

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  assign commit.running = running_q;
  assign commit.newest  = newest_q;
  assign window.running = running_q;
  assign window.origin  = origin_q;
  assign window.newest  = newest_q;

endmodule
