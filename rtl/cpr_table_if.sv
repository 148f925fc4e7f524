// =============================================================================
// cpr_table_if.sv : control to remap table access, commit and status
// =============================================================================

// A table access is held until access_done, which lasts one cycle. A commit
// request is a one-cycle pulse, answered by one commit_accepted or
// commit_refused pulse a few cycles later.
interface cpr_table_if;
  import cpr_pkg::*;

  logic                access_valid;
  logic                access_write;
  logic                access_active;
  table_index_t        access_index;
  logic         [31:0] access_wdata;
  logic                access_done;
  logic                access_error;
  logic         [31:0] access_rdata;

  logic                commit_valid;
  seq_t                commit_boundary;
  logic                commit_accepted;
  logic                commit_refused;

  logic                armed;
  logic                retiring;
  logic                copying;
  logic                clearing;
  logic                any_attached;
  logic                g_valid;
  seq_t                g;
  seq_t                boundary;
  epoch_t              epoch;

  modport ctrl(
      output access_valid,
      output access_write,
      output access_active,
      output access_index,
      output access_wdata,
      input access_done,
      input access_error,
      input access_rdata,
      output commit_valid,
      output commit_boundary,
      input commit_accepted,
      input commit_refused,
      input armed,
      input retiring,
      input copying,
      input clearing,
      input any_attached,
      input g_valid,
      input g,
      input boundary,
      input epoch
  );

  modport remap(
      input access_valid,
      input access_write,
      input access_active,
      input access_index,
      input access_wdata,
      output access_done,
      output access_error,
      output access_rdata,
      input commit_valid,
      input commit_boundary,
      output commit_accepted,
      output commit_refused,
      output armed,
      output retiring,
      output copying,
      output clearing,
      output any_attached,
      output g_valid,
      output g,
      output boundary,
      output epoch
  );
endinterface
