// =============================================================================
// cpr_ram_formal.sv : reduced RAM model for the core proofs
// =============================================================================

// Stands in for cpr_ram_sp in the core proofs only. Packet banks keep no
// data and read zero. Every other RAM keeps four words, addressed by the two
// low address bits, which is exact while the harness keeps table indices
// below four and the timeout at one or two ticks.
module cpr_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 1024
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  localparam int KEPT_WORDS = 4;
  localparam int KEPT_BITS = 2;

  if (WIDTH == cpr_pkg::BEAT_BITS) begin : g_payload
    assign read_data = '0;
  end else begin : g_words
    logic [WIDTH-1:0] memory[KEPT_WORDS];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          memory[address[KEPT_BITS-1:0]] <= write_data;
        end else begin
          read_data <= memory[address[KEPT_BITS-1:0]];
        end
      end
    end
  end

endmodule
