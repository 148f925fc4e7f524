// =============================================================================
// cpr_commit_if.sv : ingress to stream packet commit
// =============================================================================

// A commit is taken when valid and ready are both high. Exactly one response
// follows, in order. Only a held packet passes its slot to the stream.
// epoch is the rsp_epoch of the packet's lookup.
interface cpr_commit_if;
  import cpr_pkg::*;

  logic           valid;
  logic           ready;
  stream_t        stream;
  seq_t           seq;
  slot_t          slot;
  epoch_t         epoch;

  logic           rsp_valid;
  commit_result_e rsp_result;

  modport ingress(
      output valid,
      output stream,
      output seq,
      output slot,
      output epoch,
      input ready,
      input rsp_valid,
      input rsp_result
  );

  modport stream_side(
      input valid,
      input stream,
      input seq,
      input slot,
      input epoch,
      output ready,
      output rsp_valid,
      output rsp_result
  );

  modport monitor(
      input valid,
      input ready,
      input stream,
      input seq,
      input slot,
      input epoch,
      input rsp_valid,
      input rsp_result
  );
endinterface
