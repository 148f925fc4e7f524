// =============================================================================
// cpr_remap_dirty_formal.sv : four-entry dirty vector for the core proofs
// =============================================================================

// Stands in for cpr_remap_dirty in the core proofs only. The harness writes
// table entries 0 to 3 alone, so the other bits of the full vector stay
// clear and the pick below equals the full one. The assertion checks that.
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

  localparam int KEPT = 4;
  localparam int KEPT_BITS = 2;

  logic [KEPT-1:0] dirty_q;
  logic [KEPT-1:0] taken_mask;
  logic [KEPT-1:0] remaining;
  logic [KEPT_BITS-1:0] first;

  // A reach task may fail only on its own assertion, so it assumes this one
  always_comb begin
    if (rst_n && set_valid) begin
`ifdef REACH_ALL
      assume (set_index < table_index_t'(KEPT));
`else
      assert (set_index < table_index_t'(KEPT));
`endif
    end
  end

  always_comb begin
    taken_mask = '0;
    if (take_valid) begin
      taken_mask[pick_index[KEPT_BITS-1:0]] = 1'b1;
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
        dirty_q[set_index[KEPT_BITS-1:0]] <= 1'b1;
      end
    end
  end

  always_comb begin
    first = '0;
    for (int index = KEPT - 1; index >= 0; index--) begin
      if (remaining[index]) begin
        first = KEPT_BITS'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_index <= '0;
    end else begin
      pick_valid <= |remaining;
      pick_index <= table_index_t'(first);
    end
  end

endmodule
