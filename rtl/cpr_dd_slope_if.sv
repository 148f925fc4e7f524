// =============================================================================
// cpr_dd_slope_if.sv : sweep to tables slope reads
// =============================================================================

// A read issued at edge t returns the slopes of channel group 'group', bank b
// holding channel BANKS * group + b, at edge t + SLOPE_LATENCY.
interface cpr_dd_slope_if #(
    parameter int BANKS = 32,
    parameter int GROUP_BITS = 3
);
  import cpr_dd_pkg::*;

  logic                    read;
  logic   [GROUP_BITS-1:0] group;
  logic                    shadow;
  slope_t [     BANKS-1:0] slopes;

  modport sweep(output read, output group, output shadow, input slopes);

  modport tables(input read, input group, input shadow, output slopes);

  modport monitor(input read, input group, input shadow, input slopes);
endinterface
