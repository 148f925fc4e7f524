// =============================================================================
// cpr_fdw_phase_if.sv : phase and gain of one payload beat
// =============================================================================

// One value per payload beat, in beat order, with no ready.
interface cpr_fdw_phase_if;
  import cpr_fdw_pkg::*;

  logic   valid;
  phase_t phase;
  gain_t  gain;

  modport source(output valid, output phase, output gain);

  modport sink(input valid, input phase, input gain);
endinterface
