// =============================================================================
// cpr_dd_lookup_if.sv : ingress to tables header lookup
// =============================================================================

// A request is taken in every cycle that req_valid is high, one per header at
// most. Its response is valid exactly LOOKUP_LATENCY cycles later. An accepted
// lookup counts its packet in flight on copy rsp_copy until the bins judge it,
// or until the ingress gives it back with release when the packet turns out
// malformed. An accepted lookup with rsp_counted low is not in flight, and
// its packet is never released.
interface cpr_dd_lookup_if;
  import cpr_dd_pkg::*;

  logic                 req_valid;
  map_index_t           req_index;
  seq_t                 req_seq;

  logic                 rsp_valid;
  lookup_result_e       rsp_result;
  logic           [7:0] rsp_base;
  logic                 rsp_copy;
  logic                 rsp_counted;

  logic                 release_valid;
  logic                 release_copy;

  modport ingress(
      output req_valid,
      output req_index,
      output req_seq,
      input rsp_valid,
      input rsp_result,
      input rsp_base,
      input rsp_copy,
      input rsp_counted,
      output release_valid,
      output release_copy
  );

  modport tables(
      input req_valid,
      input req_index,
      input req_seq,
      output rsp_valid,
      output rsp_result,
      output rsp_base,
      output rsp_copy,
      output rsp_counted,
      input release_valid,
      input release_copy
  );

  modport monitor(
      input req_valid,
      input req_index,
      input req_seq,
      input rsp_valid,
      input rsp_result,
      input rsp_base,
      input rsp_copy,
      input rsp_counted,
      input release_valid,
      input release_copy
  );
endinterface
