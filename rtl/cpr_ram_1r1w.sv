// =============================================================================
// cpr_ram_1r1w.sv : one-write one-read RAM wrapper
// =============================================================================

// -----------------------------------------------------------------------------
// Macro instance
// -----------------------------------------------------------------------------
// Both two-port macro sizes have the same pins, so one instance text serves
// them. A_DLY and B_DLY must be tied high, as the macro datasheet requires.
`define CPR_RAM_1R1W_MACRO(CELL) \
  CELL u_sram ( \
      .A_CLK      (clk), \
      .A_MEN      (row_write), \
      .A_WEN      (row_write), \
      .A_REN      (1'b0), \
      .A_ADDR     (macro_write_address), \
      .A_DIN      (macro_write_data), \
      .A_DLY      (1'b1), \
      .A_DOUT     (unused_port_a_data), \
      .A_BM       ({MACRO_WIDTH{1'b1}}), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0), \
      .B_CLK      (clk), \
      .B_MEN      (row_read), \
      .B_WEN      (1'b0), \
      .B_REN      (row_read), \
      .B_ADDR     (macro_read_address), \
      .B_DIN      ('0), \
      .B_DLY      (1'b1), \
      .B_DOUT     (macro_read_data), \
      .B_BM       ('0), \
      .B_BIST_CLK (1'b0), \
      .B_BIST_EN  (1'b0), \
      .B_BIST_MEN (1'b0), \
      .B_BIST_WEN (1'b0), \
      .B_BIST_REN (1'b0), \
      .B_BIST_ADDR('0), \
      .B_BIST_DIN ('0), \
      .B_BIST_BM  ('0) \
  );

// A read in the same cycle as a write to the same address returns undefined
// data, because the two-port macro has no collision handling. Users must keep
// such a read at least one cycle after the write. The flip-flop array returns
// the old word in that case, which must not be relied on.
module cpr_ram_1r1w #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 1024
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  localparam int ADDRESS_BITS = $clog2(DEPTH);

`ifdef CPR_SRAM_MACROS
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACROS = WIDTH * DEPTH > FLOP_LIMIT_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
    // -------------------------------------------------------------------------
    // Macro tiling, port A writes and port B reads
    // -------------------------------------------------------------------------
    localparam int MACRO_DEPTH = 1024;
    localparam int MACRO_ADDRESS_BITS = 10;
    localparam int MACRO_WIDTH = (WIDTH > 16) ? 32 : 16;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH > MACRO_DEPTH) ? DEPTH / MACRO_DEPTH : 1;
    localparam int ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    if (DEPTH > MACRO_DEPTH && DEPTH % MACRO_DEPTH != 0) begin : g_no_tiling
      $error("cpr_ram_1r1w: no SRAM macro tiling for %0d x %0d bits", DEPTH, WIDTH);
    end

    logic [    ROW_BITS-1:0] write_row;
    logic [    ROW_BITS-1:0] read_row;
    logic [    ROW_BITS-1:0] data_row;
    logic [PADDED_WIDTH-1:0] padded_write_data;
    logic [PADDED_WIDTH-1:0] row_data          [ROWS];

    assign padded_write_data = PADDED_WIDTH'(write_data);

    if (ROWS > 1) begin : g_row_select
      assign write_row = write_address[ADDRESS_BITS-1:MACRO_ADDRESS_BITS];
      assign read_row  = read_address[ADDRESS_BITS-1:MACRO_ADDRESS_BITS];

      always_ff @(posedge clk) begin
        if (read_enable) begin
          data_row <= read_row;
        end
      end
    end else begin : g_single_row
      assign write_row = '0;
      assign read_row  = '0;
      assign data_row  = '0;
    end

    assign read_data = row_data[data_row][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic                          row_write;
      logic                          row_read;
      logic [MACRO_ADDRESS_BITS-1:0] macro_write_address;
      logic [MACRO_ADDRESS_BITS-1:0] macro_read_address;

      assign row_write           = write_enable && (write_row == ROW_BITS'(r));
      assign row_read            = read_enable && (read_row == ROW_BITS'(r));
      assign macro_write_address = MACRO_ADDRESS_BITS'(write_address);
      assign macro_read_address  = MACRO_ADDRESS_BITS'(read_address);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] macro_write_data;
        logic [MACRO_WIDTH-1:0] macro_read_data;
        /* verilator lint_off UNUSEDSIGNAL */  // port A only writes
        logic [MACRO_WIDTH-1:0] unused_port_a_data;
        /* verilator lint_on UNUSEDSIGNAL */

        assign macro_write_data = padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_read_data;

        if (MACRO_WIDTH == 32) begin : g_1024x32
          `CPR_RAM_1R1W_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
        end else begin : g_1024x16
          `CPR_RAM_1R1W_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
        end
      end
    end
  end else begin : g_array
    // -------------------------------------------------------------------------
    // Behavioural array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[read_address];
      end
    end
  end

endmodule

`undef CPR_RAM_1R1W_MACRO
