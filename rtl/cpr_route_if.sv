// =============================================================================
// cpr_route_if.sv : remap routes, epoch and station sequence to stream
// =============================================================================

// Shadow records are stable from arm_pulse until retire_pulse, since table
// writes are refused while a commit is in progress.
interface cpr_route_if #(
    parameter int NUM_STREAMS = cpr_pkg::STREAMS_MAX
);
  import cpr_pkg::*;

  route_t active_route [NUM_STREAMS];
  route_t shadow_route [NUM_STREAMS];
  logic   armed;
  seq_t   boundary;
  epoch_t epoch;
  logic   arm_pulse;
  logic   retire_pulse;

  logic   g_valid;
  seq_t   g;
  logic   rebase_pulse;

  logic   retire_ready;

  modport remap(
      output active_route,
      output shadow_route,
      output armed,
      output boundary,
      output epoch,
      output arm_pulse,
      output retire_pulse,
      output g_valid,
      output g,
      output rebase_pulse,
      input retire_ready
  );

  modport stream(
      input active_route,
      input shadow_route,
      input armed,
      input boundary,
      input epoch,
      input arm_pulse,
      input retire_pulse,
      input g_valid,
      input g,
      input rebase_pulse,
      output retire_ready
  );
endinterface
