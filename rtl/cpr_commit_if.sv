// =============================================================================
// cpr_commit_if.sv : ingress to stream packet commit
// =============================================================================

// A commit is taken when valid and ready are both high. Exactly one response
// follows, in order. Only a held packet passes its slot to the stream.
// epoch is the rsp_epoch of the packet's lookup.
//
// A packet dropped for want of a slot commits with no_slot set and its slot
// ignored. It is classified but never held, so a free position in the window
// is answered as late.
interface cpr_commit_if;
  import cpr_pkg::*;

  logic           valid;
  logic           ready;
  stream_t        stream;
  seq_t           seq;
  slot_t          slot;
  epoch_t         epoch;
  logic           no_slot;

  logic           rsp_valid;
  commit_result_e rsp_result;

  modport ingress(
      output valid,
      output stream,
      output seq,
      output slot,
      output epoch,
      output no_slot,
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
      input no_slot,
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
      input no_slot,
      input rsp_valid,
      input rsp_result
  );
endinterface
