// =============================================================================
// cpr_ram_sp.sv : single-port RAM wrapper
// =============================================================================

// -----------------------------------------------------------------------------
// Macro instance
// -----------------------------------------------------------------------------
// Every macro size has the same pins, so one instance text serves them all.
// A_DLY must be tied high, as the macro datasheet requires.
`define CPR_RAM_SP_MACRO(CELL) \
  CELL u_sram ( \
      .A_CLK      (clk), \
      .A_MEN      (row_enable), \
      .A_WEN      (row_enable && write), \
      .A_REN      (row_enable && !write), \
      .A_ADDR     (macro_address), \
      .A_DIN      (macro_write_data), \
      .A_DLY      (1'b1), \
      .A_DOUT     (macro_read_data), \
      .A_BM       ({MACRO_WIDTH{1'b1}}), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0) \
  );

// read_data holds through writes and idle cycles, as the macro output does.
// With CPR_SRAM_MACROS defined, arrays over 4,096 bits are built from IHP
// SG13G2 macros of MACRO_DEPTH words, 1,024 or 256, or 4,096 for a width of
// 16 bits. Contents start undefined in both builds.
module cpr_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 1024,
    parameter int MACRO_DEPTH = 1024
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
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
    // Macro tiling
    // -------------------------------------------------------------------------
    localparam int MACRO_ADDRESS_BITS = $clog2(MACRO_DEPTH);
    localparam int MACRO_WIDTH = (WIDTH > 32) ? 64 : (WIDTH > 16) ? 32 : (WIDTH > 8) ? 16 : 8;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH > MACRO_DEPTH) ? DEPTH / MACRO_DEPTH : 1;
    localparam int ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    if (DEPTH > MACRO_DEPTH && DEPTH % MACRO_DEPTH != 0) begin : g_no_tiling
      $error("cpr_ram_sp: no SRAM macro tiling for %0d x %0d bits", DEPTH, WIDTH);
    end

    if (MACRO_DEPTH != 1024 && MACRO_DEPTH != 256 && MACRO_DEPTH != 4096) begin : g_no_macro
      $error("cpr_ram_sp: no SRAM macro of %0d words", MACRO_DEPTH);
    end

    if (MACRO_DEPTH == 4096 && MACRO_WIDTH != 16) begin : g_no_deep_macro
      $error("cpr_ram_sp: no SRAM macro of 4096 x %0d bits in this wrapper", MACRO_WIDTH);
    end

    if (MACRO_DEPTH == 256 && MACRO_WIDTH == 8) begin : g_no_narrow_macro
      $error("cpr_ram_sp: no SRAM macro of 256 x 8 bits in this wrapper");
    end

    logic [    ROW_BITS-1:0] row;
    logic [    ROW_BITS-1:0] read_row;
    logic [PADDED_WIDTH-1:0] padded_write_data;
    logic [PADDED_WIDTH-1:0] row_data          [ROWS];

    assign padded_write_data = PADDED_WIDTH'(write_data);

    if (ROWS > 1) begin : g_row_select
      assign row = address[ADDRESS_BITS-1:MACRO_ADDRESS_BITS];

      always_ff @(posedge clk) begin
        if (enable && !write) begin
          read_row <= row;
        end
      end
    end else begin : g_single_row
      assign row      = '0;
      assign read_row = '0;
    end

    assign read_data = row_data[read_row][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic                          row_enable;
      logic [MACRO_ADDRESS_BITS-1:0] macro_address;

      assign row_enable    = enable && (row == ROW_BITS'(r));
      assign macro_address = MACRO_ADDRESS_BITS'(address);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] macro_write_data;
        logic [MACRO_WIDTH-1:0] macro_read_data;

        assign macro_write_data = padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_read_data;

        if (MACRO_DEPTH == 256 && MACRO_WIDTH == 64) begin : g_256x64
          `CPR_RAM_SP_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
          `CPR_RAM_SP_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 16) begin : g_256x16
          `CPR_RAM_SP_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
        end else if (MACRO_DEPTH == 4096) begin : g_4096x16
          `CPR_RAM_SP_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
        end else if (MACRO_WIDTH == 64) begin : g_1024x64
          `CPR_RAM_SP_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
        end else if (MACRO_WIDTH == 32) begin : g_1024x32
          `CPR_RAM_SP_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
        end else if (MACRO_WIDTH == 16) begin : g_1024x16
          `CPR_RAM_SP_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
        end else begin : g_1024x8
          `CPR_RAM_SP_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
        end
      end
    end
  end else begin : g_array
    // -------------------------------------------------------------------------
    // Behavioural array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          memory[address] <= write_data;
        end else begin
          read_data <= memory[address];
        end
      end
    end
  end

endmodule

`undef CPR_RAM_SP_MACRO
