// =============================================================================
// cpr_dd_sweep_delay.sv : per-bank running delays, clamp and read addresses
// =============================================================================

module cpr_dd_sweep_delay
  import cpr_dd_pkg::*;
#(
    parameter int BANKS            = 32,
    parameter int GROUPS           = 8,
    parameter int GROUP_INDEX_BITS = 3,
    parameter int RING_BINS        = 512,
    parameter int ADDRESS_BITS     = 12
) (
    input logic  clk,
    input logic  rst_n,
    input d0_t   d0,
    input klim_t klim,

    // Slope fetch for one group, ahead of its use
    input  logic                          fetch,
    input  logic   [GROUP_INDEX_BITS-1:0] fetch_group,
    input  logic                          fetch_shadow,
    input  epoch_t                        fetch_epoch,
    input  logic                          cancel,
    output logic                          slope_read,
    output logic   [GROUP_INDEX_BITS-1:0] slope_group,
    output logic                          slope_shadow,
    input  slope_t [           BANKS-1:0] slope_data,
    output logic                          fetch_busy,
    output logic                          start_ready,
    output logic   [GROUP_INDEX_BITS-1:0] start_group,
    output epoch_t                        start_epoch,

    // Running sums
    input  logic load,
    input  logic step,
    output logic clamped,

    // Issue register
    input  logic                                           issue,
    input  logic [$clog2(RING_BINS)-1:0]                   output_slot,
    input  logic [ GROUP_INDEX_BITS-1:0]                   group,
    output logic [            BANKS-1:0][ADDRESS_BITS-1:0] read_address
);

  localparam int SLOT_BITS = $clog2(RING_BINS);
  localparam int BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1;
  // s * i + 2^11 with i at most 4,095 + 63 fits 29 bits
  localparam int RUNNING_BITS = 29;
  localparam int WHOLE_BITS = RUNNING_BITS - SLOPE_FRACTION_BITS;
  localparam int HALF_D0_BITS = D0_BITS / 2;
  localparam int PART_BITS = SLOPE_BITS + HALF_D0_BITS;
  localparam logic [RUNNING_BITS-1:0] ROUND_HALF = RUNNING_BITS'(1) << (SLOPE_FRACTION_BITS - 1);

  typedef logic [RUNNING_BITS-1:0] running_t;
  typedef logic [SLOT_BITS-1:0] slot_t;

  if (RING_BINS != 2 ** SLOT_BITS) begin : g_bad_ring
    $error("cpr_dd_sweep_delay: the ring of %0d bins is not a power of two", RING_BINS);
  end

  // ---------------------------------------------------------------------------
  // Slope read
  // ---------------------------------------------------------------------------
  logic   [SLOPE_LATENCY-1:0] read_pipe_q;
  logic                       stale_q;
  slope_t [        BANKS-1:0] next_slopes_q;

  assign slope_read   = fetch;
  assign slope_group  = fetch_group;
  assign slope_shadow = fetch_shadow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe_q <= '0;
    end else begin
      read_pipe_q <= {read_pipe_q[SLOPE_LATENCY-2:0], fetch};
    end
  end

  always_ff @(posedge clk) begin
    if (read_pipe_q[SLOPE_LATENCY-1]) begin
      next_slopes_q <= slope_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_group <= '0;
      start_epoch <= '0;
    end else if (fetch) begin
      start_group <= fetch_group;
      start_epoch <= fetch_epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Start products s * D0 + 2^11, one bank per cycle
  // ---------------------------------------------------------------------------
  // One shared multiplier works through the banks while the previous group
  // is swept. It is cut into two 16 x 6 products to keep each stage short.
  logic                     multiply_q;
  logic     [BANK_BITS-1:0] multiply_bank_q;
  logic                     operand_valid_q;
  logic     [BANK_BITS-1:0] operand_bank_q;
  slope_t                   operand_q;
  logic                     part_valid_q;
  logic     [BANK_BITS-1:0] part_bank_q;
  logic     [PART_BITS-1:0] part_low_q;
  logic     [PART_BITS-1:0] part_high_q;
  running_t                 next_start_q    [BANKS];
  logic                     multiply_last;

  assign multiply_last = (multiply_bank_q == BANK_BITS'(BANKS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      multiply_q      <= 1'b0;
      multiply_bank_q <= '0;
      operand_valid_q <= 1'b0;
      part_valid_q    <= 1'b0;
    end else begin
      if (read_pipe_q[SLOPE_LATENCY-1]) begin
        multiply_q      <= 1'b1;
        multiply_bank_q <= '0;
      end else if (multiply_q) begin
        multiply_q      <= !multiply_last;
        multiply_bank_q <= multiply_bank_q + 1'b1;
      end
      operand_valid_q <= multiply_q;
      part_valid_q    <= operand_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (multiply_q) begin
      operand_bank_q <= multiply_bank_q;
      operand_q      <= next_slopes_q[multiply_bank_q];
    end
    if (operand_valid_q) begin
      part_bank_q <= operand_bank_q;
      part_low_q  <= operand_q * d0[HALF_D0_BITS-1:0];
      part_high_q <= operand_q * d0[D0_BITS-1:HALF_D0_BITS];
    end
    if (part_valid_q) begin
      next_start_q[part_bank_q] <= RUNNING_BITS'(part_low_q)
                                 + (RUNNING_BITS'(part_high_q) << HALF_D0_BITS) + ROUND_HALF;
    end
  end

  // A fetch cut by a restart still runs out, but its products are not used
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_busy  <= 1'b0;
      start_ready <= 1'b0;
      stale_q     <= 1'b0;
    end else begin
      if (fetch) begin
        fetch_busy <= 1'b1;
      end else if (part_valid_q && (part_bank_q == BANK_BITS'(BANKS - 1))) begin
        fetch_busy <= 1'b0;
      end

      if (fetch || load || cancel) begin
        start_ready <= 1'b0;
      end else if (part_valid_q && (part_bank_q == BANK_BITS'(BANKS - 1)) && !stale_q) begin
        start_ready <= 1'b1;
      end

      if (fetch) begin
        stale_q <= 1'b0;
      end else if (cancel) begin
        stale_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Running sums, one per bank
  // ---------------------------------------------------------------------------
  slope_t   slopes_q  [BANKS];
  running_t running_q [BANKS];
  klim_t    delay     [BANKS];
  logic     over_limit[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [WHOLE_BITS-1:0] whole;

    always_ff @(posedge clk) begin
      if (load) begin
        slopes_q[bank]  <= next_slopes_q[bank];
        running_q[bank] <= next_start_q[bank];
      end else if (step) begin
        running_q[bank] <= running_q[bank] + RUNNING_BITS'(slopes_q[bank]);
      end
    end

    assign whole = running_q[bank][RUNNING_BITS-1:SLOPE_FRACTION_BITS];
    assign over_limit[bank] = (whole > WHOLE_BITS'(klim));
    assign delay[bank] = over_limit[bank] ? klim : klim_t'(whole);
  end

  always_comb begin
    clamped = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      clamped = clamped || over_limit[bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Read addresses, slot (t + k) mod W, row slot * GROUPS + group
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_address
    slot_t slot;

    assign slot = output_slot + SLOT_BITS'(delay[bank]);

    always_ff @(posedge clk) begin
      if (issue) begin
        read_address[bank] <= ADDRESS_BITS'(slot) * ADDRESS_BITS'(GROUPS) + ADDRESS_BITS'(group);
      end
    end
  end

endmodule
