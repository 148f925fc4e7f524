// =============================================================================
// cpr_remap_dirty.sv : dirty-entry vector and copy-back pick
// =============================================================================

module cpr_remap_dirty
  import cpr_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         set_valid,
    input  table_index_t set_index,
    input  logic         take_valid,
    output logic         pick_valid,
    output table_index_t pick_index,
    output logic         any_dirty
);

  localparam int GROUP_SIZE = 32;
  localparam int OFFSET_BITS = $clog2(GROUP_SIZE);
  localparam int GROUPS = TABLE_ENTRIES / GROUP_SIZE;
  localparam int GROUP_SEL = $clog2(GROUPS);

  logic [TABLE_ENTRIES-1:0] dirty_q;
  logic [TABLE_ENTRIES-1:0] taken_mask;
  logic [TABLE_ENTRIES-1:0] remaining;
  logic [       GROUPS-1:0] group_any;
  logic [    GROUP_SEL-1:0] first_group;
  logic [   GROUP_SIZE-1:0] group_bits;
  logic [  OFFSET_BITS-1:0] first_bit;

  // ---------------------------------------------------------------------------
  // Vector
  // ---------------------------------------------------------------------------
  // take_valid removes the registered pick. The next pick is taken from the
  // vector without it, so the copy can issue one entry per cycle.
  always_comb begin
    taken_mask = '0;
    if (take_valid) begin
      taken_mask[pick_index] = 1'b1;
    end
  end

  assign remaining = dirty_q & ~taken_mask;
  assign any_dirty = |dirty_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty_q <= '0;
    end else begin
      dirty_q <= remaining;
      if (set_valid) begin
        dirty_q[set_index] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Two-level pick
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |remaining[group*GROUP_SIZE+:GROUP_SIZE];
    end
  end

  always_comb begin
    first_group = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        first_group = GROUP_SEL'(group);
      end
    end
  end

  assign group_bits = remaining[first_group*GROUP_SIZE+:GROUP_SIZE];

  always_comb begin
    first_bit = '0;
    for (int bit_index = GROUP_SIZE - 1; bit_index >= 0; bit_index--) begin
      if (group_bits[bit_index]) begin
        first_bit = OFFSET_BITS'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_index <= '0;
    end else begin
      pick_valid <= |group_any;
      pick_index <= {first_group, first_bit};
    end
  end

endmodule
