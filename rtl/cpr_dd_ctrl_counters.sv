// =============================================================================
// cpr_dd_ctrl_counters.sv : saturating event counters
// =============================================================================

module cpr_dd_ctrl_counters
  import cpr_dd_pkg::*;
#(
    parameter int INDEX_BITS = 5
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [          31:0] step       [COUNTERS],
    input  logic                  clear_valid,
    input  logic [INDEX_BITS-1:0] clear_index,
    input  logic                  clear_all,
    output logic [          31:0] count      [COUNTERS]
);

  // A clear wins over an event of the same cycle, and the event is lost
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    logic [31:0] value_q;
    logic [32:0] sum;
    logic        clear;
    logic        load;

    assign clear = clear_all || (clear_valid && (clear_index == INDEX_BITS'(counter)));
    assign sum   = {1'b0, value_q} + {1'b0, step[counter]};
    assign load  = clear || ((step[counter] != '0) && (value_q != '1));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        value_q <= '0;
      end else if (load) begin
        value_q <= clear ? '0 : sum[32] ? '1 : sum[31:0];
      end
    end

    assign count[counter] = value_q;
  end

endmodule
