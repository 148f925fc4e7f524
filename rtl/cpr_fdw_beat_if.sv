// =============================================================================
// cpr_fdw_beat_if.sv : payload beat descriptors to the weight path
// =============================================================================

// One descriptor per payload beat of an accepted packet, pad beats included,
// in beat order. There is no ready: the weight path takes one descriptor in
// every cycle, and the ingress issues one only when the data FIFO has room
// for its beat, which bounds the weights in flight.
interface cpr_fdw_beat_if;
  import cpr_fdw_pkg::*;

  logic       valid;
  logic       first;  // first payload beat of the packet
  logic       last;  // last payload beat of the packet
  logic       new_antenna;  // first beat of the packet or antenna changed
  antenna_t   antenna;  // absolute antenna, A0 + a
  channel_t   channel;
  seq_t       seq;
  logic       copy;
  frequency_t frequency;  // F0 of the packet

  modport source(
      output valid,
      output first,
      output last,
      output new_antenna,
      output antenna,
      output channel,
      output seq,
      output copy,
      output frequency
  );

  modport sink(
      input valid,
      input first,
      input last,
      input new_antenna,
      input antenna,
      input channel,
      input seq,
      input copy,
      input frequency
  );
endinterface
