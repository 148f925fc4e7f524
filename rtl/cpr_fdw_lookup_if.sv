// =============================================================================
// cpr_fdw_lookup_if.sv : ingress to tables header lookup
// =============================================================================

// A request is taken in every cycle that req_valid is high, one per header
// at most. Its response is valid exactly LOOKUP_LATENCY cycles later. The
// response fixes the packet's table copy and epoch for every later read.
interface cpr_fdw_lookup_if;
  import cpr_fdw_pkg::*;

  logic           req_valid;
  source_t        req_source;
  group_t         req_group;
  seq_t           req_seq;

  logic           rsp_valid;
  lookup_result_e rsp_result;
  logic           rsp_copy;
  epoch_t         rsp_epoch;
  antenna_t       rsp_first_antenna;
  frequency_t     rsp_frequency;

  modport ingress(
      output req_valid,
      output req_source,
      output req_group,
      output req_seq,
      input rsp_valid,
      input rsp_result,
      input rsp_copy,
      input rsp_epoch,
      input rsp_first_antenna,
      input rsp_frequency
  );

  modport tables(
      input req_valid,
      input req_source,
      input req_group,
      input req_seq,
      output rsp_valid,
      output rsp_result,
      output rsp_copy,
      output rsp_epoch,
      output rsp_first_antenna,
      output rsp_frequency
  );

  modport monitor(
      input req_valid,
      input req_source,
      input req_group,
      input req_seq,
      input rsp_valid,
      input rsp_result,
      input rsp_copy,
      input rsp_epoch,
      input rsp_first_antenna,
      input rsp_frequency
  );
endinterface
