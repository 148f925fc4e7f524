// =============================================================================
// cpr_dd_gain_if.sv : bins to tables gain reads and packet releases
// =============================================================================

// A gain read issued at edge t returns its entry at edge t + GAIN_LATENCY,
// from the shadow copy when shadow is high. release gives back the in-flight
// count of a judged packet on its lookup copy.
interface cpr_dd_gain_if;
  import cpr_dd_pkg::*;

  logic              read;
  // Eight channel bits at every size, of which the small build reads four
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [7:0] channel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              shadow;
  gain_entry_t       entry;

  logic              release_valid;
  logic              release_copy;

  modport binning(
      output read,
      output channel,
      output shadow,
      input entry,
      output release_valid,
      output release_copy
  );

  modport tables(
      input read,
      input channel,
      input shadow,
      output entry,
      input release_valid,
      input release_copy
  );

  modport monitor(
      input read,
      input channel,
      input shadow,
      input entry,
      input release_valid,
      input release_copy
  );
endinterface
