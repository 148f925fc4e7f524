// =============================================================================
// cpr_dd_packet_if.sv : ingress to bins channel powers
// =============================================================================

// One transfer per packet that passed its header checks, its lookup and its
// framing check, 6 cycles after its last beat. Transfers are at least
// P + 1 cycles apart, and the bins take every one. Only the first C lanes of
// power and saturated carry channels; the others are zero. A packet with
// counted low is not in flight on its copy, and its verdict releases nothing.
interface cpr_dd_packet_if;
  import cpr_dd_pkg::*;

  logic                         valid;
  seq_t                         seq;
  logic                         fill;
  logic   [                7:0] base;
  logic                         copy;
  logic                         counted;
  power_t [PACKET_CHANNELS-1:0] power;
  logic   [PACKET_CHANNELS-1:0] saturated;

  modport ingress(
      output valid,
      output seq,
      output fill,
      output base,
      output copy,
      output counted,
      output power,
      output saturated
  );

  modport binning(
      input valid,
      input seq,
      input fill,
      input base,
      input copy,
      input counted,
      input power,
      input saturated
  );

  modport monitor(
      input valid,
      input seq,
      input fill,
      input base,
      input copy,
      input counted,
      input power,
      input saturated
  );
endinterface
