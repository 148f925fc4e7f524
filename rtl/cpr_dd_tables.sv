// =============================================================================
// cpr_dd_tables.sv : map, gains and slopes, lookups and commits
// =============================================================================

module cpr_dd_tables
  import cpr_dd_pkg::*;
#(
    parameter int CHANNELS = 256,
    parameter int BANKS    = 32
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  config_t                cfg,
           cpr_dd_lookup_if.tables lookup,
           cpr_dd_gain_if.tables   gains,
           cpr_dd_slope_if.tables  slopes,
           cpr_dd_commit_if.tables commit,
           cpr_dd_table_if.tables  access,
    output events_t                events
);

  localparam int GROUPS = CHANNELS / BANKS;
  localparam int GROUP_INDEX_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int CHANNEL_BITS = $clog2(CHANNELS);
  localparam int BAND_BITS = 9;

  typedef logic [CHANNEL_BITS-1:0] channel_t;

  // ---------------------------------------------------------------------------
  // Commit state
  // ---------------------------------------------------------------------------
  logic   cleared;
  logic   copy_idle;
  logic   map_copy_idle;
  logic   slope_copy_idle;
  logic   map_active;
  logic   slope_active;
  logic   map_pending;
  logic   slope_pending;
  logic   busy;
  seq_t   boundary;
  epoch_t epoch;
  logic   lookup_seq_error;
  logic   lookup_copy;
  logic   lookup_read;
  logic   lookup_counted;
  logic   takeback_valid;
  logic   decide_copy_q;
  logic   late_commit_event;
  logic   refused_event;
  logic   early_commit_event;
  logic   commit_done_event;

  assign copy_idle = map_copy_idle && slope_copy_idle;

  cpr_dd_tables_commit u_commit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .cleared              (cleared),
      .lookup_valid         (lookup.req_valid),
      .lookup_seq           (lookup.req_seq),
      .lookup_seq_error     (lookup_seq_error),
      .lookup_copy          (lookup_copy),
      .lookup_read          (lookup_read),
      .lookup_counted       (lookup_counted),
      .takeback_valid       (takeback_valid),
      .takeback_copy        (decide_copy_q),
      .ingress_release_valid(lookup.release_valid),
      .ingress_release_copy (lookup.release_copy),
      .bins_release_valid   (gains.release_valid),
      .bins_release_copy    (gains.release_copy),
      .restart_request      (access.restart),
      .command_valid        (access.command_valid),
      .command_rebase       (access.command_rebase),
      .command_commit       (access.command_commit),
      .command_seq          (access.commit_seq),
      .command_done         (access.command_done),
      .command_refused      (access.command_refused),
      .command_late         (access.command_late),
      .running              (commit.running),
      .newest               (commit.newest),
      .next_output          (commit.next_output),
      .copy_idle            (copy_idle),
      .map_active           (map_active),
      .slope_active         (slope_active),
      .map_pending          (map_pending),
      .slope_pending        (slope_pending),
      .busy                 (busy),
      .armed                (access.armed),
      .early                (access.early),
      .highest_valid        (access.h_valid),
      .highest              (access.highest),
      .boundary             (boundary),
      .epoch                (epoch),
      .commit_arm           (commit.arm),
      .late_commit_event    (late_commit_event),
      .refused_event        (refused_event),
      .early_commit_event   (early_commit_event),
      .commit_done_event    (commit_done_event)
  );

  // ---------------------------------------------------------------------------
  // Map and gain RAMs
  // ---------------------------------------------------------------------------
  map_entry_t  map_data           [2];
  gain_entry_t gain_data          [2];
  expect_t     expect_count       [2];
  logic        gain_read_copy;
  logic        slope_clear_valid;
  channel_t    slope_clear_index;
  logic        slope_write_valid;
  channel_t    slope_write_index;
  slope_t      slope_write_data;
  logic        slope_access_copy;
  channel_t    slope_access_index;
  slope_t      slope_access_data;

  assign gain_read_copy = map_active ^ gains.shadow;

  cpr_dd_tables_store #(
      .CHANNELS(CHANNELS)
  ) u_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (map_active),
      .busy              (busy),
      .copying           (busy && !map_pending),
      .slope_active      (slope_active),
      .lookup_read       (lookup_read),
      .lookup_copy       (lookup_copy),
      .lookup_index      (lookup.req_index),
      .gain_read         (gains.read),
      .gain_read_copy    (gain_read_copy),
      .gain_channel      (channel_t'(gains.channel)),
      .map_data          (map_data),
      .gain_data         (gain_data),
      .expect_count      (expect_count),
      .cleared           (cleared),
      .slope_clear_valid (slope_clear_valid),
      .slope_clear_index (slope_clear_index),
      .slope_write_valid (slope_write_valid),
      .slope_write_index (slope_write_index),
      .slope_write_data  (slope_write_data),
      .slope_access_copy (slope_access_copy),
      .slope_access_index(slope_access_index),
      .slope_access_data (slope_access_data),
      .op_valid          (access.op_valid),
      .op                (access.op),
      .table_id          (access.table_id),
      .index             (access.index),
      .write_data        (access.write_data[0]),
      .op_done           (access.op_done),
      .op_error          (access.op_error),
      .read_data         (access.read_data[0]),
      .copy_idle         (map_copy_idle)
  );

  assign access.read_data[1] = '0;

  // Only the first staging word carries a field of these tables
  logic unused_write_data;
  assign unused_write_data = ^access.write_data[1];

  // ---------------------------------------------------------------------------
  // Slopes
  // ---------------------------------------------------------------------------
  cpr_dd_tables_slopes #(
      .CHANNELS        (CHANNELS),
      .BANKS           (BANKS),
      .GROUP_INDEX_BITS(GROUP_INDEX_BITS)
  ) u_slopes (
      .clk         (clk),
      .rst_n       (rst_n),
      .cleared     (cleared),
      .clear_valid (slope_clear_valid),
      .clear_index (slope_clear_index),
      .active      (slope_active),
      .copying     (busy && !slope_pending),
      .read        (slopes.read),
      .read_group  (GROUP_INDEX_BITS'(slopes.group)),
      .read_shadow (slopes.shadow),
      .read_slopes (slopes.slopes),
      .write_valid (slope_write_valid),
      .write_index (slope_write_index),
      .write_data  (slope_write_data),
      .access_copy (slope_access_copy),
      .access_index(slope_access_index),
      .access_data (slope_access_data),
      .idle        (slope_copy_idle)
  );

  // ---------------------------------------------------------------------------
  // Lookup, stage one: sequence decision and map read
  // ---------------------------------------------------------------------------
  logic           decide_valid_q;
  lookup_result_e decide_result_q;
  logic           decide_check_q;
  logic           decide_counted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_valid_q   <= 1'b0;
      decide_check_q   <= 1'b0;
      decide_counted_q <= 1'b0;
    end else begin
      decide_valid_q   <= lookup.req_valid;
      decide_check_q   <= lookup_read;
      decide_counted_q <= lookup_counted;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup.req_valid) begin
      decide_result_q <= lookup_seq_error ? LOOKUP_SEQ_ERROR : LOOKUP_UNMAPPED;
      decide_copy_q   <= lookup_copy;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup, stage two: entry checks against C and CHANNELS
  // ---------------------------------------------------------------------------
  map_entry_t                     decide_entry;
  logic           [BAND_BITS-1:0] packet_channels;
  logic           [BAND_BITS-1:0] band_end;
  logic                           entry_misaligned;
  logic                           entry_unusable;
  logic                           entry_valid_q;
  lookup_result_e                 entry_result_q;
  logic                           entry_copy_q;
  logic                           entry_counted_q;
  logic           [          7:0] entry_base_q;

  assign decide_entry = map_data[decide_copy_q];
  assign packet_channels = BAND_BITS'(1) << cfg.channels_log2;
  assign band_end = BAND_BITS'(decide_entry.base) + packet_channels;
  assign entry_misaligned = (BAND_BITS'(decide_entry.base) & (packet_channels - 1'b1)) != '0;
  assign entry_unusable = !decide_entry.valid || entry_misaligned
                       || (band_end > BAND_BITS'(CHANNELS));
  assign takeback_valid = decide_counted_q && entry_unusable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= decide_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_valid_q) begin
      if (decide_check_q) begin
        entry_result_q <= entry_unusable ? LOOKUP_UNMAPPED : LOOKUP_ACCEPTED;
      end else begin
        entry_result_q <= decide_result_q;
      end
      entry_copy_q    <= decide_copy_q;
      entry_counted_q <= decide_counted_q;
      entry_base_q    <= decide_entry.base;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup, stage three: response
  // ---------------------------------------------------------------------------
  logic                 response_valid_q;
  lookup_result_e       response_result_q;
  logic                 response_copy_q;
  logic                 response_counted_q;
  logic           [7:0] response_base_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= entry_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid_q) begin
      response_result_q <= entry_result_q;
      response_copy_q    <= entry_copy_q;
      response_counted_q <= entry_counted_q;
      response_base_q    <= entry_base_q;
    end
  end

  assign lookup.rsp_valid = response_valid_q;
  assign lookup.rsp_result = response_result_q;
  assign lookup.rsp_copy = response_copy_q;
  assign lookup.rsp_base = response_base_q;
  assign lookup.rsp_counted = response_counted_q && (response_result_q == LOOKUP_ACCEPTED);

  // ---------------------------------------------------------------------------
  // Gain reads of the bins
  // ---------------------------------------------------------------------------
  // A read during the clear returns the cleared entry, because the clear
  // holds the RAM port.
  logic        gain_pending_q;
  logic        gain_copy_q;
  logic        gain_zero_q;
  gain_entry_t gain_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_pending_q <= 1'b0;
    end else begin
      gain_pending_q <= gains.read;
    end
  end

  always_ff @(posedge clk) begin
    if (gains.read) begin
      gain_copy_q <= gain_read_copy;
      gain_zero_q <= !cleared;
    end
  end

  always_ff @(posedge clk) begin
    if (gain_pending_q) begin
      gain_entry_q <= gain_zero_q ? '0 : gain_data[gain_copy_q];
    end
  end

  assign gains.entry = gain_entry_q;

  // ---------------------------------------------------------------------------
  // Status and commit outputs
  // ---------------------------------------------------------------------------
  assign access.busy = busy;
  assign access.boundary = boundary;
  assign access.epoch = epoch;
  assign access.cleared = cleared;
  assign access.expect_active = expect_count[map_active];
  assign access.expect_shadow = expect_count[!map_active];

  assign commit.map_pending = map_pending;
  assign commit.slope_pending = slope_pending;
  assign commit.boundary = boundary;
  assign commit.epoch = epoch;
  assign commit.expect_active = expect_count[map_active];
  assign commit.expect_shadow = expect_count[!map_active];

  always_comb begin
    events              = '0;
    events.late_commit  = late_commit_event;
    events.refused      = refused_event;
    events.early_commit = early_commit_event;
    events.commit_done  = commit_done_event;
  end

endmodule
