// =============================================================================
// cpr_dd_tables_slopes.sv : slope copies in flops and their copy-back
// =============================================================================

module cpr_dd_tables_slopes
  import cpr_dd_pkg::*;
#(
    parameter int CHANNELS         = 256,
    parameter int BANKS            = 32,
    parameter int GROUP_INDEX_BITS = (CHANNELS > BANKS) ? $clog2(CHANNELS / BANKS) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          cleared,
    input  logic                          clear_valid,
    input  logic   [$clog2(CHANNELS)-1:0] clear_index,
    input  logic                          active,
    input  logic                          copying,
    input  logic                          read,
    input  logic   [GROUP_INDEX_BITS-1:0] read_group,
    input  logic                          read_shadow,
    output slope_t [           BANKS-1:0] read_slopes,
    input  logic                          write_valid,
    input  logic   [$clog2(CHANNELS)-1:0] write_index,
    input  slope_t                        write_data,
    input  logic                          access_copy,
    input  logic   [$clog2(CHANNELS)-1:0] access_index,
    output slope_t                        access_data,
    output logic                          idle
);

  localparam int CHANNEL_BITS = $clog2(CHANNELS);

  typedef logic [CHANNEL_BITS-1:0] channel_t;

  slope_t   slope_q          [2][CHANNELS];

  // ---------------------------------------------------------------------------
  // Copy-back, active to shadow
  // ---------------------------------------------------------------------------
  // Flops have no port to share, so the copy runs every cycle, and a read of
  // the sweep registers the values from before the edge of any copy write.
  logic     copy_read;
  channel_t copy_read_index;
  logic     copy_write;
  channel_t copy_write_index;

  cpr_table_copy #(
      .ENTRIES(CHANNELS)
  ) u_copy (
      .clk        (clk),
      .rst_n      (rst_n),
      .mark_valid (write_valid),
      .mark_index (write_index),
      .run        (copying),
      .port_free  (1'b1),
      .read_valid (copy_read),
      .read_index (copy_read_index),
      .write_valid(copy_write),
      .write_index(copy_write_index),
      .idle       (idle)
  );

  // The copied value is taken at the write, from the active copy, which
  // nothing writes while the copy-back runs
  logic unused_copy_read;
  assign unused_copy_read = ^{copy_read, copy_read_index};

  // ---------------------------------------------------------------------------
  // Entries: clear, APB write and copy-back write, all to fixed copies
  // ---------------------------------------------------------------------------
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
      logic clear_here;
      logic write_here;
      logic copy_here;

      assign clear_here = clear_valid && (clear_index == channel_t'(channel));
      assign write_here = write_valid && (active != 1'(copy))
                       && (write_index == channel_t'(channel));
      assign copy_here = copy_write && (active != 1'(copy))
                      && (copy_write_index == channel_t'(channel));

      always_ff @(posedge clk) begin
        if (clear_here) begin
          slope_q[copy][channel] <= '0;
        end else if (write_here) begin
          slope_q[copy][channel] <= write_data;
        end else if (copy_here) begin
          slope_q[copy][channel] <= slope_q[!copy][channel];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep reads, one group of BANKS slopes
  // ---------------------------------------------------------------------------
  // A read during the clear returns zeros, as a gain read does, because the
  // clear has not yet reached every entry.
  logic                          read_pending_q;
  logic                          read_copy_q;
  logic                          read_zero_q;
  logic   [GROUP_INDEX_BITS-1:0] read_group_q;
  slope_t [           BANKS-1:0] read_slopes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read;
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      read_copy_q  <= active ^ read_shadow;
      read_zero_q  <= !cleared;
      read_group_q <= read_group;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_ff @(posedge clk) begin
      if (read_pending_q) begin
        read_slopes_q[bank] <= read_zero_q ? '0 : slope_q[read_copy_q][int'(read_group_q)*BANKS+bank];
      end
    end
  end

  assign read_slopes = read_slopes_q;

  // ---------------------------------------------------------------------------
  // APB read
  // ---------------------------------------------------------------------------
  assign access_data = slope_q[access_copy][access_index];

endmodule
