// =============================================================================
// cpr_ctrl_counters.sv : saturating event counters
// =============================================================================

module cpr_ctrl_counters
  import cpr_pkg::*;
#(
    parameter int STEP_BITS = 3
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [STEP_BITS-1:0] step       [COUNTERS],
    input  logic                 clear_valid,
    input  logic [          3:0] clear_index,
    input  logic [         31:0] clear_mask,
    output logic [         31:0] count      [COUNTERS]
);

  // A clear and an increment in one cycle leave the increment
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    logic [31:0] value_q;
    logic [31:0] base;
    logic [32:0] sum;

    assign base = (clear_valid && (clear_index == 4'(counter))) ? value_q & ~clear_mask : value_q;
    assign sum  = {1'b0, base} + 33'(step[counter]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        value_q <= '0;
      end else begin
        value_q <= sum[32] ? '1 : sum[31:0];
      end
    end

    assign count[counter] = value_q;
  end

endmodule
