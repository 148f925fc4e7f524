// =============================================================================
// cpr_dd_bins_norm.sv : running means, gain reads and normalization
// =============================================================================

module cpr_dd_bins_norm
  import cpr_dd_pkg::*;
#(
    parameter int CHANNELS     = 256,
    parameter int BANKS        = 32,
    parameter int RING_BINS    = 512,
    parameter int ADDRESS_BITS = 12,
    parameter int ID_BITS      = 2
) (
    input logic   clk,
    input logic   rst_n,
    input logic   restart,
    input shift_t norm_shift,
    input rate_t  mean_rate,

    input logic arm,
    input logic map_pending,
    input seq_t boundary,

    input  logic                         job_valid,
    input  seq_t                         job_bin,
    input  logic   [                7:0] job_base,
    input  log2_t                        job_channels_log2,
    input  power_t [PACKET_CHANNELS-1:0] job_power,
    input  logic   [PACKET_CHANNELS-1:0] job_saturated,
    input  logic                         job_copy,
    input  logic                         job_counted,
    input  logic   [        ID_BITS-1:0] job_id,
    output logic                         busy,

    input logic verdict_release_valid,
    input logic verdict_release_copy,

    cpr_dd_gain_if.binning gains,
    cpr_dd_mean_if.binning means,

    output logic                         row_valid,
    output logic   [        ID_BITS-1:0] row_id,
    output logic   [   ADDRESS_BITS-1:0] row_address,
    output logic   [  $clog2(BANKS)-1:0] row_offset,
    output logic   [PACKET_CHANNELS-1:0] row_lanes,
    output value_t [PACKET_CHANNELS-1:0] row_values,
    output logic                         saturated
);

  localparam int GROUPS = CHANNELS / BANKS;
  localparam int GROUP_INDEX_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int SLOT_BITS = $clog2(RING_BINS);
  localparam int BANK_BITS = $clog2(BANKS);
  localparam int CHANNEL_BITS = $clog2(CHANNELS);
  localparam int LANE_BITS = $clog2(PACKET_CHANNELS);
  localparam int ROWS = CHANNELS / PACKET_CHANNELS;
  localparam int ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PRODUCT_BITS = DEVIATION_BITS + GAIN_BITS + 1;
  localparam int PARTIAL_BITS = DEVIATION_BITS + GAIN_BITS / 2;
  localparam int RELEASE_COUNT_BITS = 3;

  typedef logic signed [DEVIATION_BITS-1:0] deviation_t;
  typedef logic signed [PRODUCT_BITS-1:0] product_t;
  typedef logic signed [PARTIAL_BITS-1:0] partial_t;
  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [LANE_BITS-1:0] lane_t;
  typedef logic [RELEASE_COUNT_BITS-1:0] release_count_t;

  typedef struct packed {
    logic [ID_BITS-1:0]         id;
    logic [ADDRESS_BITS-1:0]    address;
    logic [BANK_BITS-1:0]       offset;
    logic [PACKET_CHANNELS-1:0] lanes;
  } row_fields_t;

  // ---------------------------------------------------------------------------
  // Job register
  // ---------------------------------------------------------------------------
  logic                         job_q;
  seq_t                         bin_q;
  logic   [                7:0] base_q;
  lane_t                        last_lane_q;
  power_t [PACKET_CHANNELS-1:0] power_q;
  logic   [PACKET_CHANNELS-1:0] power_saturated_q;
  logic                         copy_q;
  logic                         counted_q;
  logic   [        ID_BITS-1:0] id_q;
  logic                         stale_q;
  lane_t                        lane_q;

  row_t                         job_row;
  logic                         emit;
  logic                         emit_last;
  logic                         emitted_q;
  logic                         row_switch;
  logic                         load;

  // Mean row tag and port use
  logic                         work_valid_q;
  row_t                         work_row_q;
  logic                         writeback_q;
  row_t                         writeback_row_q;
  logic                         fill_q;

  assign job_row = row_t'(base_q >> LANE_BITS);
  assign row_switch = !work_valid_q || (work_row_q != job_row);

  // A packet on another mean row starts one cycle after the previous packet's
  // last lane, so that the previous row is complete at its write-back.
  assign emit = job_q && !(lane_q == '0 && row_switch && emitted_q);
  assign emit_last = emit && (lane_q == last_lane_q);
  assign load = emit && (lane_q == '0) && row_switch;
  assign busy = job_q || job_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_q        <= 1'b0;
      stale_q      <= 1'b0;
      lane_q       <= '0;
      emitted_q    <= 1'b0;
      work_valid_q <= 1'b0;
      writeback_q  <= 1'b0;
      fill_q       <= 1'b0;
    end else begin
      emitted_q   <= emit;
      writeback_q <= load && work_valid_q;
      fill_q      <= load;
      if (load) begin
        work_valid_q    <= 1'b1;
        work_row_q      <= job_row;
        writeback_row_q <= work_row_q;
      end

      if (job_valid) begin
        job_q             <= 1'b1;
        stale_q           <= restart;
        bin_q             <= job_bin;
        base_q            <= job_base;
        last_lane_q       <= lane_t'((1 << job_channels_log2) - 1);
        power_q           <= job_power;
        power_saturated_q <= job_saturated;
        copy_q            <= job_copy;
        counted_q         <= job_counted;
        id_q              <= job_id;
        lane_q            <= '0;
      end else begin
        if (restart) begin
          stale_q <= 1'b1;
        end
        if (emit_last) begin
          job_q  <= 1'b0;
          lane_q <= '0;
        end else if (emit) begin
          lane_q <= lane_q + 1'b1;
        end
      end
    end
  end

  // Store row of the packet
  logic        [       SLOT_BITS-1:0] slot;
  logic        [GROUP_INDEX_BITS-1:0] group;
  row_fields_t                        fields;

  assign slot = bin_q[SLOT_BITS-1:0];
  assign group = (GROUPS > 1) ? GROUP_INDEX_BITS'(base_q >> BANK_BITS) : '0;
  assign fields = '{
          id: id_q,
          address: ADDRESS_BITS'({slot, group}),
          offset: BANK_BITS'(base_q),
          lanes: PACKET_CHANNELS'((1 << (32'(last_lane_q) + 1)) - 1)
      };

  // ---------------------------------------------------------------------------
  // Gain reads
  // ---------------------------------------------------------------------------
  // The copy is chosen at each read. A map swap between two reads of one
  // packet moves the same physical copy from shadow to active, so the packet
  // keeps its gains across the swap.
  logic [CHANNEL_BITS-1:0] channel;
  logic                    read_shadow;

  assign channel       = CHANNEL_BITS'(base_q) + CHANNEL_BITS'(lane_q);
  assign read_shadow   = map_pending && (seq_diff(bin_q, boundary) >= 0);

  assign gains.read    = emit;
  assign gains.channel = 8'(channel);
  assign gains.shadow  = read_shadow;

  // ---------------------------------------------------------------------------
  // Releases
  // ---------------------------------------------------------------------------
  // A packet is released after its last gain read. Releases of packets that
  // the verdict drops wait for a cycle without one. A packet that was never
  // counted in flight releases nothing.
  release_count_t [1:0] release_count_q;
  logic                 own_release;
  logic                 verdict_release_out;
  logic                 verdict_release_copy_out;

  assign verdict_release_copy_out = (release_count_q[0] == '0);
  assign own_release = emit_last && counted_q;
  assign verdict_release_out = !own_release && (release_count_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_count_q <= '0;
    end else begin
      for (int copy = 0; copy < 2; copy++) begin
        release_count_q[copy] <= release_count_q[copy]
            + release_count_t'(verdict_release_valid && (verdict_release_copy == 1'(copy)))
            - release_count_t'(verdict_release_out && (verdict_release_copy_out == 1'(copy)));
      end
    end
  end

  assign gains.release_valid = own_release || verdict_release_out;
  assign gains.release_copy  = own_release ? copy_q : verdict_release_copy_out;

  // ---------------------------------------------------------------------------
  // Restart bits
  // ---------------------------------------------------------------------------
  // Every commit arm makes each channel restartable. Only a read from the
  // commit's gains (shadow while armed, either after the swap) takes the
  // mark, so values of bins before the boundary leave it set. The arm pulse
  // comes in the first cycle in which the commit's copy is readable, so a read
  // in that cycle already takes the mark.
  logic [CHANNELS-1:0] restartable_q;
  logic                commit_gains;
  logic                restart_mark;

  assign commit_gains = read_shadow || !map_pending;
  assign restart_mark = (arm || restartable_q[channel]) && commit_gains;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restartable_q <= '0;
    end else begin
      if (arm) begin
        restartable_q <= '1;
      end
      if (emit && commit_gains) begin
        restartable_q[channel] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane pipeline, read and wait stages
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    valid;
    logic                    last;
    logic                    stale;
    logic                    restart_mark;
    logic                    power_saturated;
    lane_t                   lane;
    logic [CHANNEL_BITS-1:0] channel;
    power_t                  power;
    row_fields_t             fields;
  } lane_stage_t;

  lane_stage_t read_stage_q;
  lane_stage_t mean_stage_q;
  lane_stage_t read_stage;

  assign read_stage = '{
          valid: emit,
          last: emit_last,
          stale: stale_q || restart,
          restart_mark: restart_mark,
          power_saturated: power_saturated_q[lane_q],
          lane: lane_q,
          channel: channel,
          power: power_q[lane_q],
          fields: fields
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_stage_q <= '0;
      mean_stage_q <= '0;
    end else begin
      read_stage_q       <= read_stage;
      mean_stage_q       <= read_stage_q;
      read_stage_q.stale <= read_stage.stale || restart;
      mean_stage_q.stale <= read_stage_q.stale || restart;
    end
  end

  // ---------------------------------------------------------------------------
  // Mean store, one row of PACKET_CHANNELS means
  // ---------------------------------------------------------------------------
  // The row of the packet is read at its first lane and the previous row is
  // written back in the next cycle, in time for the first mean stage.
  localparam int MEAN_ROW_BITS = MEAN_BITS * PACKET_CHANNELS;

  mean_t [PACKET_CHANNELS-1:0] work_means_q;
  logic  [  MEAN_ROW_BITS-1:0] ram_read_data;
  logic                        ram_enable;
  logic                        ram_write;
  row_t                        ram_address;

  // Control reads
  logic                        mean_request_q;
  logic  [   CHANNEL_BITS-1:0] mean_channel_q;
  logic                        mean_issue;
  logic                        mean_answer_q;
  row_t                        mean_row;

  assign mean_row = row_t'(mean_channel_q >> LANE_BITS);
  assign mean_issue = mean_request_q && !load && !writeback_q;

  assign ram_enable = load || writeback_q || mean_issue;
  assign ram_write = writeback_q;
  assign ram_address = load ? job_row : writeback_q ? writeback_row_q : mean_row;

  cpr_ram_sp #(
      .WIDTH      (MEAN_ROW_BITS),
      .DEPTH      (ROWS),
      .MACRO_DEPTH(256)
  ) u_means (
      .clk       (clk),
      .enable    (ram_enable),
      .write     (ram_write),
      .address   (ram_address),
      .write_data(work_means_q),
      .read_data (ram_read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_request_q <= 1'b0;
      mean_answer_q  <= 1'b0;
    end else begin
      mean_answer_q <= mean_issue;
      if (means.read && !mean_request_q) begin
        mean_request_q <= 1'b1;
        mean_channel_q <= CHANNEL_BITS'(means.channel);
      end else if (mean_issue) begin
        mean_request_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Mean stage
  // ---------------------------------------------------------------------------
  logic       [CHANNELS-1:0] primed_q;
  mean_t                     power_scaled;
  mean_t                     mean_old;
  mean_t                     mean_start;
  mean_t                     mean_new;
  deviation_t                deviation;
  logic                      prime;
  lane_t                     mean_lane;

  assign mean_lane = lane_t'(mean_stage_q.channel);
  assign power_scaled = {mean_stage_q.power, MEAN_FRACTION_BITS'(0)};
  assign mean_old = work_means_q[mean_lane];
  assign prime = !primed_q[mean_stage_q.channel]
              || (mean_stage_q.restart_mark && gains.entry.restart);
  assign mean_start = prime ? power_scaled : mean_old;
  assign deviation = deviation_t'({2'b00, power_scaled}) - deviation_t'({2'b00, mean_start});
  assign mean_new = MEAN_BITS'(deviation_t'({2'b00, mean_start}) + (deviation >>> mean_rate));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      primed_q <= '0;
    end else if (restart) begin
      primed_q <= '0;
    end else if (mean_stage_q.valid && !mean_stage_q.stale) begin
      primed_q[mean_stage_q.channel] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_q) begin
      work_means_q <= ram_read_data;
    end else if (mean_stage_q.valid && !mean_stage_q.stale) begin
      work_means_q[mean_lane] <= mean_new;
    end
  end

  // Means leave through the working row when it holds the channel, because
  // the store copy of that row is older. A channel not primed reads as 0.
  mean_t [PACKET_CHANNELS-1:0] answer_row;
  lane_t                       answer_lane;

  assign answer_row  = (work_valid_q && (work_row_q == mean_row)) ? work_means_q : ram_read_data;
  assign answer_lane = lane_t'(mean_channel_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      means.done <= 1'b0;
    end else begin
      means.done <= mean_answer_q;
    end
    if (mean_answer_q) begin
      means.primed <= primed_q[mean_channel_q];
      means.mean   <= primed_q[mean_channel_q] ? answer_row[answer_lane] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Product stages, x = sat16((D * g + 2^(NSHIFT+7)) >>> (NSHIFT + 8))
  // ---------------------------------------------------------------------------
  // The 42 x 16 product is split into two 42 x 8 halves over two stages.
  typedef struct packed {
    logic        valid;
    logic        last;
    logic        stale;
    logic        power_saturated;
    lane_t       lane;
    row_fields_t fields;
  } value_stage_t;

  value_stage_t multiply_q;
  deviation_t   multiply_deviation_q;
  gain_t        multiply_gain_q;
  value_stage_t sum_q;
  partial_t     partial_low_q;
  partial_t     partial_high_q;
  value_stage_t shift_q;
  product_t     product_q;
  shift_t       shift_norm_q;

  partial_t     partial_low;
  partial_t     partial_high;
  product_t     product;
  product_t     rounding;
  product_t     shifted;
  logic         clipped;
  value_t       value;

  assign partial_low = partial_t'(multiply_deviation_q)
                     * partial_t'({1'b0, multiply_gain_q[GAIN_BITS/2-1:0]});
  assign partial_high = partial_t'(multiply_deviation_q)
                      * partial_t'({1'b0, multiply_gain_q[GAIN_BITS-1:GAIN_BITS/2]});

  assign rounding = product_t'(1) <<< (6'(shift_norm_q) + 6'd7);
  assign product = product_t'(partial_low_q) + (product_t'(partial_high_q) <<< (GAIN_BITS / 2))
                 + rounding;

  assign shifted = product_q >>> (6'(shift_norm_q) + 6'd8);
  assign clipped = (shifted > product_t'(32767)) || (shifted < -product_t'(32768));
  assign value = (shifted > product_t'(32767)) ? value_t'(16'sh7FFF)
               : (shifted < -product_t'(32768)) ? value_t'(-16'sh8000)
               : value_t'(shifted);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      multiply_q <= '0;
      sum_q      <= '0;
      shift_q    <= '0;
    end else begin
      multiply_q <= '{
          valid: mean_stage_q.valid,
          last: mean_stage_q.last,
          stale: mean_stage_q.stale || restart,
          power_saturated: mean_stage_q.power_saturated,
          lane: mean_stage_q.lane,
          fields: mean_stage_q.fields
      };
      sum_q <= multiply_q;
      sum_q.stale <= multiply_q.stale || restart;
      shift_q <= sum_q;
      shift_q.stale <= sum_q.stale || restart;
    end
  end

  always_ff @(posedge clk) begin
    multiply_deviation_q <= deviation;
    multiply_gain_q      <= gains.entry.gain;
    partial_low_q        <= partial_low;
    partial_high_q       <= partial_high;
    product_q            <= product;
    shift_norm_q         <= norm_shift;
  end

  assign saturated = shift_q.valid && (shift_q.power_saturated || clipped);

  // ---------------------------------------------------------------------------
  // Row assembly
  // ---------------------------------------------------------------------------
  // The row leaves with the packet's last lane. Rows of packets cut by a
  // restart are dropped.
  value_t [PACKET_CHANNELS-1:0] values_q;

  always_ff @(posedge clk) begin
    if (shift_q.valid) begin
      values_q[shift_q.lane] <= value;
    end
  end

  always_comb begin
    row_values = values_q;
    row_values[shift_q.lane] = value;
  end

  assign row_valid   = shift_q.valid && shift_q.last && !shift_q.stale && !restart;
  assign row_id      = shift_q.fields.id;
  assign row_address = shift_q.fields.address;
  assign row_offset  = shift_q.fields.offset;
  assign row_lanes   = shift_q.fields.lanes;

endmodule
