// =============================================================================
// cpr_slot_if.sv : ingress slot request to buffer free list
// =============================================================================

// The request is held until granted, refused or withdrawn. grant and refuse
// are high only in a cycle with req_valid high, never together. After grant
// the slot in grant_slot belongs to the ingress, and after refuse the packet
// has no slot.
interface cpr_slot_if;
  import cpr_pkg::*;

  logic        req_valid;
  stream_t     req_stream;
  port_t       req_port;
  user_flags_t req_flags;
  logic        grant;
  slot_t       grant_slot;
  logic        refuse;

  modport ingress(
      output req_valid,
      output req_stream,
      output req_port,
      output req_flags,
      input grant,
      input grant_slot,
      input refuse
  );

  modport buffer(
      input req_valid,
      input req_stream,
      input req_port,
      input req_flags,
      output grant,
      output grant_slot,
      output refuse
  );

  modport monitor(
      input req_valid,
      input req_stream,
      input req_port,
      input req_flags,
      input grant,
      input grant_slot,
      input refuse
  );
endinterface
