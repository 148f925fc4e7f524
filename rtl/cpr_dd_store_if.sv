// =============================================================================
// cpr_dd_store_if.sv : filterbank ring write and read ports
// =============================================================================

// Row r of bank b holds channel BANKS * (r mod GROUPS) + b of the bin in slot
// r / GROUPS. A write takes every bank it names in that cycle and has
// priority, so the sweep's read of the same cycle is refused (read_taken low)
// and must be issued again. Read data of a taken read is valid at edge
// t + STORE_LATENCY.
interface cpr_dd_store_if #(
    parameter int BANKS = 32,
    parameter int ADDRESS_BITS = 12
);
  import cpr_dd_pkg::*;

  logic                                        write;
  logic   [ADDRESS_BITS-1:0]                   write_address;
  logic   [       BANKS-1:0]                   write_mask;
  value_t [       BANKS-1:0]                   write_data;

  logic                                        read;
  logic   [       BANKS-1:0][ADDRESS_BITS-1:0] read_address;
  logic                                        read_taken;
  value_t [       BANKS-1:0]                   read_data;

  modport binning(output write, output write_address, output write_mask, output write_data);

  modport sweep(output read, output read_address, input read_taken, input read_data);

  modport store(
      input write,
      input write_address,
      input write_mask,
      input write_data,
      input read,
      input read_address,
      output read_taken,
      output read_data
  );

  modport monitor(
      input write,
      input write_address,
      input write_mask,
      input write_data,
      input read,
      input read_address,
      input read_taken,
      input read_data
  );
endinterface
