// =============================================================================
// cpr_dd_record_if.sv : search to report candidate records
// =============================================================================

// The report takes a record in every cycle that valid is high and drops it
// when its FIFO is full.
interface cpr_dd_record_if;
  import cpr_dd_pkg::*;

  logic    valid;
  record_t record;

  modport search(output valid, output record);

  modport report(input valid, input record);

  modport monitor(input valid, input record);
endinterface
