// =============================================================================
// cpr_dd_window_if.sv : bin window and slot ownership between bins and sweep
// =============================================================================

// Bins up to newest are closed, and every closed bin before cleared is also
// clean in the store, so an output t is due once d(newest, t) >= KLIM and
// d(cleared, t + KLIM) > 0. walk_valid reports each bin from 'cleared' on as
// it becomes clean, with its incomplete mark. Before a slot is cleared for bin
// n the bins need d(reader, n - W) > 0, and they raise skip_request with
// skip_floor = n - W + 1 until the sweep has moved reader to the floor.
interface cpr_dd_window_if;
  import cpr_dd_pkg::*;

  logic running;
  seq_t origin;
  seq_t newest;
  seq_t cleared;

  logic walk_valid;
  seq_t walk_bin;
  logic walk_incomplete;

  logic skip_request;
  seq_t skip_floor;

  seq_t reader;

  modport binning(
      output running,
      output origin,
      output newest,
      output cleared,
      output walk_valid,
      output walk_bin,
      output walk_incomplete,
      output skip_request,
      output skip_floor,
      input reader
  );

  modport sweep(
      input running,
      input origin,
      input newest,
      input cleared,
      input walk_valid,
      input walk_bin,
      input walk_incomplete,
      input skip_request,
      input skip_floor,
      output reader
  );

  modport monitor(
      input running,
      input origin,
      input newest,
      input cleared,
      input walk_valid,
      input walk_bin,
      input walk_incomplete,
      input skip_request,
      input skip_floor,
      input reader
  );
endinterface
