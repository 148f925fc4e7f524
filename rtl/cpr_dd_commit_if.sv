// =============================================================================
// cpr_dd_commit_if.sv : commit state of the tables and time-base progress
// =============================================================================

// While map_pending is high, bins t with d(t, boundary) >= 0 are normalized
// with the shadow gains and take the shadow EXPECT. While slope_pending is
// high, outputs t with d(t, boundary) >= 0 are swept with the shadow slopes
// and carry epoch + 1. arm is a registered pulse at every accepted commit,
// an immediate one included, high in the first cycle in which the commit's
// copies can be read. The bins report the newest closed bin and the
// sweep its next output, from which the tables take their swaps.
interface cpr_dd_commit_if;
  import cpr_dd_pkg::*;

  logic    arm;
  logic    map_pending;
  logic    slope_pending;
  seq_t    boundary;
  epoch_t  epoch;
  expect_t expect_active;
  expect_t expect_shadow;

  logic    running;
  seq_t    newest;
  seq_t    next_output;

  modport tables(
      output arm,
      output map_pending,
      output slope_pending,
      output boundary,
      output epoch,
      output expect_active,
      output expect_shadow,
      input running,
      input newest,
      input next_output
  );

  modport binning(
      input arm,
      input map_pending,
      input slope_pending,
      input boundary,
      input epoch,
      input expect_active,
      input expect_shadow,
      output running,
      output newest
  );

  modport sweep(
      input map_pending,
      input slope_pending,
      input boundary,
      input epoch,
      input running,
      output next_output
  );

  modport monitor(
      input arm,
      input map_pending,
      input slope_pending,
      input boundary,
      input epoch,
      input expect_active,
      input expect_shadow,
      input running,
      input newest,
      input next_output
  );
endinterface
