// =============================================================================
// cpr_fdw_weight_if.sv : weight FIFO to the lanes
// =============================================================================

// One weight per payload beat in beat order, taken when valid and ready are
// both high.
interface cpr_fdw_weight_if;
  import cpr_fdw_pkg::*;

  logic    valid;
  logic    ready;
  weight_t weight;

  modport source(output valid, output weight, input ready);

  modport sink(input valid, input weight, output ready);
endinterface
