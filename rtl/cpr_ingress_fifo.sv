// =============================================================================
// cpr_ingress_fifo.sv : payload beat staging FIFO of one input
// =============================================================================

module cpr_ingress_fifo
  import cpr_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic  push,
    input beat_t push_data,
    input logic  push_end,
    input logic  push_bad,

    input  logic  pop,
    output logic  head_valid,
    output beat_t head_data,
    output logic  head_end,
    output logic  head_bad,

    output logic full
);

  localparam int INDEX_BITS = $clog2(DEPTH);

  if (DEPTH != 2 ** INDEX_BITS) begin : g_bad_depth
    $error("cpr_ingress_fifo: depth must be a power of two");
  end

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [INDEX_BITS:0] count_t;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // Data and flags sit in separate arrays so that the data array stays at
  // 4,096 bits, the largest store that is kept in flip-flops.
  beat_t        data_array  [DEPTH];
  logic   [1:0] flag_array  [DEPTH];
  index_t       write_index;
  index_t       read_index;
  count_t       count;

  always_ff @(posedge clk) begin
    if (push) begin
      data_array[write_index] <= push_data;
      flag_array[write_index] <= {push_end, push_bad};
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers and occupancy
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
    end else begin
      if (push) begin
        write_index <= write_index + 1'b1;
      end
      if (pop) begin
        read_index <= read_index + 1'b1;
      end
      count <= count + count_t'(push) - count_t'(pop);
    end
  end

  assign head_valid = count != '0;
  assign head_data  = data_array[read_index];
  assign head_end   = flag_array[read_index][1];
  assign head_bad   = flag_array[read_index][0];
  assign full       = count == count_t'(DEPTH);

endmodule
