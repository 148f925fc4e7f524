// =============================================================================
// cpr_dd_result_if.sv : sweep to search result hand-over
// =============================================================================

// Events leave the sweep in time order with a valid and ready handshake: a
// finished pass hands over result buffer 'buffer' for output output_time,
// a skip reports that every output from output_time for skip_count outputs
// was skipped, and a restart follows every pass finished before a re-base or
// a disable. The search reads a handed-over buffer one trial at a
// time, data in the cycle after the address, and gives it back with done.
interface cpr_dd_result_if #(
    parameter int TRIALS = 64,
    parameter int TRIAL_BITS = 6,
    parameter int SUM_BITS = 24
);
  import cpr_dd_pkg::*;

  logic                          valid;
  logic                          ready;
  result_kind_e                  kind;
  logic                          buffer;
  seq_t                          output_time;
  seq_t                          skip_count;
  epoch_t                        epoch;
  logic                          incomplete;
  logic         [    TRIALS-1:0] clamped;

  logic                          read;
  logic                          read_buffer;
  logic         [TRIAL_BITS-1:0] read_trial;
  logic signed  [  SUM_BITS-1:0] read_sum;

  logic                          done;
  logic                          done_buffer;

  modport sweep(
      output valid,
      input ready,
      output kind,
      output buffer,
      output output_time,
      output skip_count,
      output epoch,
      output incomplete,
      output clamped,
      input read,
      input read_buffer,
      input read_trial,
      output read_sum,
      input done,
      input done_buffer
  );

  modport search(
      input valid,
      output ready,
      input kind,
      input buffer,
      input output_time,
      input skip_count,
      input epoch,
      input incomplete,
      input clamped,
      output read,
      output read_buffer,
      output read_trial,
      input read_sum,
      output done,
      output done_buffer
  );

  modport monitor(
      input valid,
      input ready,
      input kind,
      input buffer,
      input output_time,
      input skip_count,
      input epoch,
      input incomplete,
      input clamped,
      input read,
      input read_buffer,
      input read_trial,
      input read_sum,
      input done,
      input done_buffer
  );
endinterface
