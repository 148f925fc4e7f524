// =============================================================================
// cpr_write_if.sv : ingress write port into the packet buffer
// =============================================================================

// Entries are taken in order when valid and ready are both high. An entry
// with release_slot high writes nothing and returns its slot to the free list
// after every earlier entry of the port has reached its bank. last marks the
// final beat of a packet, after which the slot holds all of its payload.
interface cpr_write_if;
  import cpr_pkg::*;

  logic        valid;
  logic        ready;
  slot_t       slot;
  beat_index_t beat;
  beat_t       data;
  logic        last;
  logic        release_slot;

  modport ingress(
      output valid,
      output slot,
      output beat,
      output data,
      output last,
      output release_slot,
      input ready
  );

  modport buffer(
      input valid,
      input slot,
      input beat,
      input data,
      input last,
      input release_slot,
      output ready
  );

  modport monitor(
      input valid,
      input ready,
      input slot,
      input beat,
      input data,
      input last,
      input release_slot
  );
endinterface
