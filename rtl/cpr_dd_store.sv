// =============================================================================
// cpr_dd_store.sv : filterbank ring, one RAM bank per channel lane
// =============================================================================

module cpr_dd_store
  import cpr_dd_pkg::*;
#(
    parameter int CHANNELS  = 256,
    parameter int BANKS     = 32,
    parameter int RING_BINS = 512
) (
    input logic clk,
    cpr_dd_store_if.store store
);

  localparam int GROUPS = CHANNELS / BANKS;
  localparam int DEPTH = RING_BINS * GROUPS;
  localparam int ADDRESS_BITS = $clog2(DEPTH);
  // A full-size bank is exactly one 4096 x 16 macro
  localparam int BANK_MACRO_DEPTH = (DEPTH % 4096 == 0) ? 4096 : 1024;

  if (DEPTH != 2 ** ADDRESS_BITS) begin : g_bad_depth
    $error("cpr_dd_store: %0d rows per bank is not a power of two", DEPTH);
  end

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------
  // A write takes every bank, so the read of that cycle is refused even in
  // banks the write leaves idle.
  logic read_taken_q;

  assign store.read_taken = store.read && !store.write;

  always_ff @(posedge clk) begin
    read_taken_q <= store.read_taken;
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                      enable;
    logic   [ADDRESS_BITS-1:0] address;
    value_t                    ram_data;

    assign enable  = store.write ? store.write_mask[bank] : store.read;
    assign address = store.write ? store.write_address : store.read_address[bank];

    cpr_ram_sp #(
        .WIDTH      (VALUE_BITS),
        .DEPTH      (DEPTH),
        .MACRO_DEPTH(BANK_MACRO_DEPTH)
    ) u_ram (
        .clk       (clk),
        .enable    (enable),
        .write     (store.write),
        .address   (address),
        .write_data(store.write_data[bank]),
        .read_data (ram_data)
    );

    // Output register, loaded only in the cycle after a taken read
    always_ff @(posedge clk) begin
      if (read_taken_q) begin
        store.read_data[bank] <= ram_data;
      end
    end
  end

endmodule
