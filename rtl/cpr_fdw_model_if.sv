// =============================================================================
// cpr_fdw_model_if.sv : antenna model reads and packet release
// =============================================================================

// A read issued in cycle t returns its entry in cycle t + MODEL_LATENCY and
// is never refused, because reads of the weight path have priority over the
// copy-back. done marks the last model read of a packet, with the copy it
// read, so that the tables can count packets in flight per copy.
interface cpr_fdw_model_if;
  import cpr_fdw_pkg::*;

  logic         read_valid;
  logic         read_copy;
  antenna_t     read_antenna;
  logic         done;
  logic         done_copy;

  logic         entry_valid;
  model_entry_t entry;

  modport phase(
      output read_valid,
      output read_copy,
      output read_antenna,
      output done,
      output done_copy,
      input entry_valid,
      input entry
  );

  modport tables(
      input read_valid,
      input read_copy,
      input read_antenna,
      input done,
      input done_copy,
      output entry_valid,
      output entry
  );
endinterface
