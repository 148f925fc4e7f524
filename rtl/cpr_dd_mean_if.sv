// =============================================================================
// cpr_dd_mean_if.sv : control to bins mean reads
// =============================================================================

// A read request is answered by one done pulse with the channel's mean and
// primed bit, after the normalization pipeline leaves the mean store free.
interface cpr_dd_mean_if;
  import cpr_dd_pkg::*;

  logic        read;
  // Eight channel bits at every size, of which the small build reads four
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [7:0] channel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        done;
  mean_t       mean;
  logic        primed;

  modport control(output read, output channel, input done, input mean, input primed);

  modport binning(input read, input channel, output done, output mean, output primed);

  modport monitor(input read, input channel, input done, input mean, input primed);
endinterface
