// =============================================================================
// tb_dd_sweep_model_pkg.sv : reference model of the dedispersion sweep
// =============================================================================

package tb_dd_sweep_model_pkg;
  import cpr_dd_pkg::*;

  localparam int CHANNELS = CHANNELS_FULL;
  localparam int TRIALS = TRIALS_FULL;
  localparam int SLOPE_ONE = 1 << SLOPE_FRACTION_BITS;

  typedef int values_t[CHANNELS];
  typedef int slopes_t[CHANNELS];

  typedef struct {
    int          sums[TRIALS];
    bit          clamped[TRIALS];
  } pass_t;

  // ---------------------------------------------------------------------------
  // Delay of channel c in trial d
  // ---------------------------------------------------------------------------
  // k = min((s * (D0 + d) + 2^11) >> 12, KLIM), the product taken exactly
  function automatic int delay(input int slope, input int d0, input int trial, input int klim,
                               output bit clamped);
    longint exact;
    longint whole;
    exact   = longint'(slope) * longint'(d0 + trial) + longint'(SLOPE_ONE / 2);
    whole   = exact >>> SLOPE_FRACTION_BITS;
    clamped = (whole > klim);
    return clamped ? klim : int'(whole);
  endfunction

  // ---------------------------------------------------------------------------
  // Bins, slopes and the expected passes
  // ---------------------------------------------------------------------------
  class sweep_model;
    // Channel values and incomplete marks of every bin written, by number
    values_t bin_values      [seq_t];
    bit      incomplete[seq_t];
    // Slopes of each epoch
    slopes_t epochs    [epoch_t];

    function void add_bin(seq_t bin, values_t values, bit mark);
      bin_values[bin]       = values;
      incomplete[bin] = mark;
    endfunction

    function void forget_before(seq_t bin);
      seq_t keys[$];
      foreach (bin_values[key]) begin
        if (seq_diff(key, bin) < 0) keys.push_back(key);
      end
      foreach (keys[index]) begin
        bin_values.delete(keys[index]);
        incomplete.delete(keys[index]);
      end
    endfunction

    function bit knows(seq_t output_time, int klim);
      for (int offset = 0; offset <= klim; offset++) begin
        if (!bin_values.exists(output_time + seq_t'(offset))) return 0;
      end
      return 1;
    endfunction

    // S[d] = sum over channels of x[c][t + k(d, c)]
    function pass_t sweep(seq_t output_time, epoch_t epoch, int d0, int klim);
      pass_t result;
      bit    clamped;
      int    k;
      for (int trial = 0; trial < TRIALS; trial++) begin
        result.sums[trial]     = 0;
        result.clamped[trial] = 0;
        for (int channel = 0; channel < CHANNELS; channel++) begin
          k = delay(epochs[epoch][channel], d0, trial, klim, clamped);
          result.sums[trial] += bin_values[output_time+seq_t'(k)][channel];
          result.clamped[trial] |= clamped;
        end
      end
      return result;
    endfunction

    // Some bin t .. t + KLIM was closed incomplete
    function bit output_incomplete(seq_t output_time, int klim);
      for (int offset = 0; offset <= klim; offset++) begin
        if (incomplete[output_time+seq_t'(offset)]) return 1;
      end
      return 0;
    endfunction
  endclass

endpackage
