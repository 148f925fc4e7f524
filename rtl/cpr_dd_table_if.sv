// =============================================================================
// cpr_dd_table_if.sv : control to tables access, commands and status
// =============================================================================

// An operation or a command is a one-cycle request, answered by one done
// pulse some cycles later; the control unit holds pready low in between. A
// refused operation answers with error, a refused command with refused.
interface cpr_dd_table_if;
  import cpr_dd_pkg::*;

  logic                                 op_valid;
  table_op_e                            op;
  table_id_e                            table_id;
  logic      [MAP_INDEX_BITS-1:0]       index;
  logic      [               1:0][31:0] write_data;
  logic                                 op_done;
  logic                                 op_error;
  logic      [               1:0][31:0] read_data;

  logic                                 command_valid;
  logic                                 command_rebase;
  logic                                 command_commit;
  seq_t                                 commit_seq;
  logic                                 command_done;
  logic                                 command_refused;
  logic                                 command_late;

  logic                                 restart;

  logic                                 busy;
  logic                                 armed;
  logic                                 cleared;
  logic                                 early;
  logic                                 h_valid;
  seq_t                                 highest;
  seq_t                                 boundary;
  epoch_t                               epoch;
  expect_t                              expect_active;
  expect_t                              expect_shadow;

  modport control(
      output op_valid,
      output op,
      output table_id,
      output index,
      output write_data,
      input op_done,
      input op_error,
      input read_data,
      output command_valid,
      output command_rebase,
      output command_commit,
      output commit_seq,
      input command_done,
      input command_refused,
      input command_late,
      output restart,
      input busy,
      input armed,
      input cleared,
      input early,
      input h_valid,
      input highest,
      input boundary,
      input epoch,
      input expect_active,
      input expect_shadow
  );

  modport tables(
      input op_valid,
      input op,
      input table_id,
      input index,
      input write_data,
      output op_done,
      output op_error,
      output read_data,
      input command_valid,
      input command_rebase,
      input command_commit,
      input commit_seq,
      output command_done,
      output command_refused,
      output command_late,
      input restart,
      output busy,
      output armed,
      output cleared,
      output early,
      output h_valid,
      output highest,
      output boundary,
      output epoch,
      output expect_active,
      output expect_shadow
  );

  modport monitor(
      input op_valid,
      input op,
      input table_id,
      input index,
      input write_data,
      input op_done,
      input op_error,
      input read_data,
      input command_valid,
      input command_rebase,
      input command_commit,
      input commit_seq,
      input command_done,
      input command_refused,
      input command_late,
      input restart,
      input busy,
      input armed,
      input cleared,
      input early,
      input h_valid,
      input highest,
      input boundary,
      input epoch,
      input expect_active,
      input expect_shadow
  );
endinterface
