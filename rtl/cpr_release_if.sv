// =============================================================================
// cpr_release_if.sv : stream to egress releases
// =============================================================================

// releasable[k] is high when the head of stream k is held or has its fill
// decided and its route for the head sequence names this output. A request is
// taken when req_valid and req_ready are both high. Exactly one response
// follows, in order.
interface cpr_release_if #(
    parameter int NUM_STREAMS = cpr_pkg::STREAMS_MAX
);
  import cpr_pkg::*;

  logic [NUM_STREAMS-1:0] releasable;

  logic    req_valid;
  logic    req_ready;
  stream_t req_stream;

  logic    rsp_valid;
  logic    rsp_fill;
  slot_t   rsp_slot;
  seq_t    rsp_seq;
  route_t  rsp_route;
  epoch_t  rsp_epoch;

  modport egress(
      input releasable,
      output req_valid,
      output req_stream,
      input req_ready,
      input rsp_valid,
      input rsp_fill,
      input rsp_slot,
      input rsp_seq,
      input rsp_route,
      input rsp_epoch
  );

  modport stream_side(
      output releasable,
      input req_valid,
      input req_stream,
      output req_ready,
      output rsp_valid,
      output rsp_fill,
      output rsp_slot,
      output rsp_seq,
      output rsp_route,
      output rsp_epoch
  );

  modport monitor(
      input releasable,
      input req_valid,
      input req_stream,
      input req_ready,
      input rsp_valid,
      input rsp_fill,
      input rsp_slot,
      input rsp_seq,
      input rsp_route,
      input rsp_epoch
  );
endinterface
