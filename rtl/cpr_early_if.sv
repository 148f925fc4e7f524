// =============================================================================
// cpr_early_if.sv : remap to stream early late and duplicate check
// =============================================================================

// Combinational answer in the cycle of the query. The answer may be stale by
// the events still in the stream pipeline, which is safe because a late or
// duplicate packet stays so.
interface cpr_early_if;
  import cpr_pkg::*;

  logic    query_valid;
  stream_t query_stream;
  seq_t    query_seq;
  logic    late;
  logic    duplicate;

  modport remap(
      output query_valid,
      output query_stream,
      output query_seq,
      input late,
      input duplicate
  );

  modport stream(
      input query_valid,
      input query_stream,
      input query_seq,
      output late,
      output duplicate
  );
endinterface
