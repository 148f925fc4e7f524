// =============================================================================
// cpr_buffer_fifo.sv : flip-flop staging FIFO
// =============================================================================

module cpr_buffer_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    input  logic             pop,
    output logic [WIDTH-1:0] head,
    output logic             empty,
    output logic             full
);

  localparam int INDEX_BITS = $clog2(DEPTH);
  localparam int COUNT_BITS = $clog2(DEPTH + 1);

  logic [     WIDTH-1:0] storage     [DEPTH];
  logic [INDEX_BITS-1:0] write_index;
  logic [INDEX_BITS-1:0] read_index;
  logic [COUNT_BITS-1:0] count;

  assign empty = (count == '0);
  assign full  = (count == COUNT_BITS'(DEPTH));
  assign head  = storage[read_index];

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  function automatic logic [INDEX_BITS-1:0] next_index(input logic [INDEX_BITS-1:0] index);
    return (index == INDEX_BITS'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
    end else begin
      if (push) begin
        write_index <= next_index(write_index);
      end

      if (pop) begin
        read_index <= next_index(read_index);
      end

      count <= count + COUNT_BITS'(push) - COUNT_BITS'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_index] <= push_data;
    end
  end

endmodule
