// =============================================================================
// cpr_read_if.sv : egress read port, flags lookup and slot free
// =============================================================================

// Read requests are taken in order when req_valid and req_ready are both
// high, and their data returns in the same order on rsp_valid. flags is a
// combinational lookup of the input header flags kept for flags_slot. A free
// is taken when free_valid and free_ready are both high.
interface cpr_read_if;
  import cpr_pkg::*;

  logic        req_valid;
  logic        req_ready;
  slot_t       req_slot;
  beat_index_t req_beat;

  logic        rsp_valid;
  beat_t       rsp_data;

  slot_t       flags_slot;
  user_flags_t flags;

  logic        free_valid;
  logic        free_ready;
  slot_t       free_slot;

  modport egress(
      output req_valid,
      output req_slot,
      output req_beat,
      input req_ready,
      input rsp_valid,
      input rsp_data,
      output flags_slot,
      input flags,
      output free_valid,
      output free_slot,
      input free_ready
  );

  modport buffer(
      input req_valid,
      input req_slot,
      input req_beat,
      output req_ready,
      output rsp_valid,
      output rsp_data,
      input flags_slot,
      output flags,
      input free_valid,
      input free_slot,
      output free_ready
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_slot,
      input req_beat,
      input rsp_valid,
      input rsp_data,
      input flags_slot,
      input flags,
      input free_valid,
      input free_ready,
      input free_slot
  );
endinterface
