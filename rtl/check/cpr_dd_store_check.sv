// =============================================================================
// cpr_dd_store_check.sv : store port priority and read latency assertions
// =============================================================================

module cpr_dd_store_check
  import cpr_dd_pkg::*;
#(
    parameter int BANKS        = 32,
    parameter int ADDRESS_BITS = 12
) (
    input logic                                        clk,
    input logic                                        write,
    input logic   [       BANKS-1:0]                   write_mask,
    input logic   [ADDRESS_BITS-1:0]                   write_address,
    input logic                                        read,
    input logic   [       BANKS-1:0][ADDRESS_BITS-1:0] read_address,
    input logic                                        read_taken,
    input value_t [       BANKS-1:0]                   read_data
);

  // The store has no reset. Its checks start once the ports are known.
  logic [STORE_LATENCY-1:0] taken_history;
  logic [STORE_LATENCY-1:0] known_history;

  always_ff @(posedge clk) begin
    taken_history <= {taken_history[STORE_LATENCY-2:0], read_taken === 1'b1};
    known_history <= {known_history[STORE_LATENCY-2:0], !$isunknown({read, write})};
  end

  // ---------------------------------------------------------------------------
  // Port priority
  // ---------------------------------------------------------------------------
  // A write refuses the read of its cycle, and a read alone is always taken
  assert property (@(posedge clk) !$isunknown({read, write}) |-> read_taken == (read && !write));

  assert property (@(posedge clk) write === 1'b1 |-> !$isunknown({write_mask, write_address}));

  assert property (@(posedge clk) read_taken === 1'b1 |-> !$isunknown(read_address));

  // ---------------------------------------------------------------------------
  // Read latency
  // ---------------------------------------------------------------------------
  // Read data moves only STORE_LATENCY edges after a taken read
  assert property (@(posedge clk) &known_history && !taken_history[STORE_LATENCY-1] |-> $stable(
      read_data
  ));

endmodule
