// =============================================================================
// cpr_egress_fifo.sv : output beat FIFO with in-order allocation
// =============================================================================

module cpr_egress_fifo
  import cpr_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic                           alloc_header,
    input  logic                           alloc_header_fill,
    input  size_code_e                     alloc_header_size,
    input  logic                           alloc_beat,
    input  logic                           alloc_beat_last,
    output logic       [$clog2(DEPTH)-1:0] alloc_index,
    output logic       [  $clog2(DEPTH):0] count,

    input logic                      header_write,
    input logic  [$clog2(DEPTH)-1:0] header_index,
    input beat_t                     header_data,
    input logic                      beat_write,
    input logic  [$clog2(DEPTH)-1:0] beat_index,
    input beat_t                     beat_data,

    input logic mark_junk,

    input  logic       pop,
    output logic       head_ready,
    output logic       head_header,
    output logic       head_last,
    output logic       head_fill,
    output size_code_e head_size,
    output logic       head_junk,
    output beat_t      head_data,
    output logic       next_ready
);

  localparam int INDEX_BITS = $clog2(DEPTH);

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [INDEX_BITS:0] count_t;

  typedef struct packed {
    logic       filled;
    logic       header;
    logic       last;
    logic       fill;
    size_code_e size;
    logic       junk;
  } entry_flags_t;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // The data array stays at 4,096 bits so that it is kept in flip-flops.
  beat_t        data_array       [DEPTH];
  entry_flags_t flag_array       [DEPTH];
  index_t       read_index;
  index_t       beat_alloc_index;
  index_t       next_index;

  assign beat_alloc_index = alloc_index + index_t'(alloc_header);
  assign next_index       = read_index + 1'b1;

  always_ff @(posedge clk) begin
    if (header_write) begin
      data_array[header_index] <= header_data;
    end
    if (beat_write) begin
      data_array[beat_index] <= beat_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry flags
  // ---------------------------------------------------------------------------
  // Every entry is marked junk while the output is disabled. Only header
  // entries are looked at, and allocation clears the mark.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        flag_array[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (mark_junk) begin
          flag_array[entry].junk <= 1'b1;
        end
        if (pop && index_t'(entry) == read_index) begin
          flag_array[entry].filled <= 1'b0;
        end
        if ((header_write && index_t'(entry) == header_index)
            || (beat_write && index_t'(entry) == beat_index)) begin
          flag_array[entry].filled <= 1'b1;
        end
      end
      if (alloc_header) begin
        flag_array[alloc_index] <= '{
            filled: 1'b0,
            header: 1'b1,
            last: alloc_header_fill,
            fill: alloc_header_fill,
            size: alloc_header_size,
            junk: 1'b0
        };
      end
      if (alloc_beat) begin
        flag_array[beat_alloc_index] <= '{
            filled: 1'b0,
            header: 1'b0,
            last: alloc_beat_last,
            fill: 1'b0,
            size: SIZE_256,
            junk: 1'b0
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers and occupancy
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_index <= '0;
      read_index  <= '0;
      count       <= '0;
    end else begin
      alloc_index <= alloc_index + index_t'(alloc_header) + index_t'(alloc_beat);
      if (pop) begin
        read_index <= read_index + 1'b1;
      end
      count <= count + count_t'(alloc_header) + count_t'(alloc_beat) - count_t'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Head
  // ---------------------------------------------------------------------------
  // next_ready looks through a beat written in this cycle, so a header can be
  // presented in the cycle its first payload beat returns.
  assign head_ready = count != '0 && flag_array[read_index].filled;
  assign head_header = flag_array[read_index].header;
  assign head_last = flag_array[read_index].last;
  assign head_fill = flag_array[read_index].fill;
  assign head_size = flag_array[read_index].size;
  assign head_junk = flag_array[read_index].junk;
  assign head_data = data_array[read_index];
  assign next_ready  = count > count_t'(1)
                       && (flag_array[next_index].filled
                           || (beat_write && beat_index == next_index));

endmodule
