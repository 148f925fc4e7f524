// =============================================================================
// cpr_fifo_check.sv : generic FIFO occupancy assertions
// =============================================================================

module cpr_fifo_check #(
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       pop,
    input logic                       pop_valid,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int COUNT_BITS = $clog2(DEPTH + 1);

  logic [COUNT_BITS-1:0] reference_count;
  logic                  reset_released;

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference_count <= '0;
    end else begin
      reference_count <= reference_count + COUNT_BITS'(push) - COUNT_BITS'(pop);
    end
  end

  // Low in the first cycle after reset. $past is not used, because its value
  // at the first edge of a run is unknown.
  always_ff @(posedge clk) begin
    reset_released <= rst_n;
  end

  // ---------------------------------------------------------------------------
  // Overflow and underflow
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(count) < DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pop_valid);

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) count == reference_count);

  a_reset_empty :
  assert property (@(posedge clk) rst_n && !reset_released |-> count == '0);

endmodule
