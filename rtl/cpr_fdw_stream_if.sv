// =============================================================================
// cpr_fdw_stream_if.sv : framed beats between engine units
// =============================================================================

// Every packet is one header beat and exactly P payload beats, all bytes
// valid. A beat moves when valid and ready are both high. epoch is the
// packet's weight epoch and is meaningful on the header beat.
interface cpr_fdw_stream_if;
  import cpr_fdw_pkg::*;

  logic   valid;
  logic   ready;
  beat_t  data;
  logic   header;
  logic   last;
  epoch_t epoch;

  modport source(output valid, output data, output header, output last, output epoch, input ready);

  modport sink(input valid, input data, input header, input last, input epoch, output ready);

  modport monitor(input valid, input ready, input data, input header, input last, input epoch);
endinterface
