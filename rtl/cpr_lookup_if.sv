// =============================================================================
// cpr_lookup_if.sv : ingress to remap table lookup
// =============================================================================

// One lookup outstanding per ingress. A request is taken when req_valid and
// req_ready are both high. Exactly one response follows, a few cycles later.
// rsp_epoch is the epoch of the table copy that routed the header.
interface cpr_lookup_if;
  import cpr_pkg::*;

  logic           req_valid;
  logic           req_ready;
  source_t        req_source;
  group_t         req_group;
  seq_t           req_seq;

  logic           rsp_valid;
  lookup_result_e rsp_result;
  stream_t        rsp_stream;
  port_t          rsp_port;
  epoch_t         rsp_epoch;

  modport ingress(
      output req_valid,
      output req_source,
      output req_group,
      output req_seq,
      input req_ready,
      input rsp_valid,
      input rsp_result,
      input rsp_stream,
      input rsp_port,
      input rsp_epoch
  );

  modport remap(
      input req_valid,
      input req_source,
      input req_group,
      input req_seq,
      output req_ready,
      output rsp_valid,
      output rsp_result,
      output rsp_stream,
      output rsp_port,
      output rsp_epoch
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_source,
      input req_group,
      input req_seq,
      input rsp_valid,
      input rsp_result,
      input rsp_stream,
      input rsp_port,
      input rsp_epoch
  );
endinterface
