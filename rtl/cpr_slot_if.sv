// =============================================================================
// cpr_slot_if.sv : ingress slot request to buffer free list
// =============================================================================

// The request is held until granted or withdrawn. grant is high only in a
// cycle with req_valid high, and the slot in grant_slot then belongs to the
// ingress.
interface cpr_slot_if;
  import cpr_pkg::*;

  logic        req_valid;
  stream_t     req_stream;
  port_t       req_port;
  user_flags_t req_flags;
  logic        grant;
  slot_t       grant_slot;

  modport ingress(
      output req_valid,
      output req_stream,
      output req_port,
      output req_flags,
      input grant,
      input grant_slot
  );

  modport buffer(
      input req_valid,
      input req_stream,
      input req_port,
      input req_flags,
      output grant,
      output grant_slot
  );

  modport monitor(
      input req_valid,
      input req_stream,
      input req_port,
      input req_flags,
      input grant,
      input grant_slot
  );
endinterface
