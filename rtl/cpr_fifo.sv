// =============================================================================
// cpr_fifo.sv : generic flip-flop FIFO
// =============================================================================

module cpr_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_data,

    input  logic                       pop,
    output logic                       pop_valid,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int INDEX_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_BITS = $clog2(DEPTH + 1);
  localparam int STORE_LIMIT_BITS = 4096;
  localparam int SLICE_LIMIT = (STORE_LIMIT_BITS / DEPTH > 0) ? STORE_LIMIT_BITS / DEPTH : 1;
  localparam int SLICE_BITS = (WIDTH < SLICE_LIMIT) ? WIDTH : SLICE_LIMIT;
  localparam int SLICES = (WIDTH + SLICE_BITS - 1) / SLICE_BITS;

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  localparam index_t LAST_INDEX = index_t'(DEPTH - 1);

  if (DEPTH < 1) begin : g_bad_depth
    $error("cpr_fifo: depth must be at least one");
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // Storage is cut into slices of at most 4,096 bits, the largest array that
  // is kept in flip-flops, so a wide FIFO needs no RAM.
  index_t write_index;
  index_t read_index;
  count_t occupancy;

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    localparam int LOW = slice * SLICE_BITS;
    localparam int BITS = (WIDTH - LOW < SLICE_BITS) ? WIDTH - LOW : SLICE_BITS;

    logic [BITS-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (push) begin
        storage[write_index] <= push_data[LOW+:BITS];
      end
    end

    assign pop_data[LOW+:BITS] = storage[read_index];
  end

  // ---------------------------------------------------------------------------
  // Pointers and occupancy
  // ---------------------------------------------------------------------------
  // Pointers wrap at DEPTH, which need not be a power of two.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      occupancy   <= '0;
    end else begin
      if (push) begin
        write_index <= (write_index == LAST_INDEX) ? '0 : write_index + 1'b1;
      end
      if (pop) begin
        read_index <= (read_index == LAST_INDEX) ? '0 : read_index + 1'b1;
      end
      occupancy <= occupancy + count_t'(push) - count_t'(pop);
    end
  end

  assign pop_valid = occupancy != '0;
  assign count     = occupancy;

endmodule
