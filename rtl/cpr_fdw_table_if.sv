// =============================================================================
// cpr_fdw_table_if.sv : control unit to tables, access and commits
// =============================================================================

// Table accesses: a request is held until access_done, which comes with the
// read data and the refusal flag. A write is refused while a commit is in
// progress and changes nothing. Commit commands: command_valid is a one-cycle
// pulse, answered in the same cycle by command_refused or command_late.
interface cpr_fdw_table_if;
  import cpr_fdw_pkg::*;

  // Access
  logic                              access_valid;
  table_op_e                         access_op;
  logic                              access_model;  // 1 model, 0 map
  logic         [MAP_INDEX_BITS-1:0] access_index;
  model_entry_t                      access_write_model;
  map_entry_t                        access_write_map;
  logic                              access_done;
  logic                              access_refused;
  model_entry_t                      access_read_model;
  map_entry_t                        access_read_map;

  // Commit command
  logic                              command_valid;
  logic                              command_rebase;
  seq_t                              command_seq;
  logic                              command_refused;
  logic                              command_late;

  // Status
  logic                              cleared;  // clear after reset finished
  logic                              commit_busy;  // armed, retiring or copying back
  logic                              commit_armed;
  logic                              commit_done;  // one-cycle pulse
  logic                              highest_valid;
  seq_t                              highest;
  seq_t                              boundary;
  epoch_t                            epoch;

  modport control(
      output access_valid,
      output access_op,
      output access_model,
      output access_index,
      output access_write_model,
      output access_write_map,
      input access_done,
      input access_refused,
      input access_read_model,
      input access_read_map,
      output command_valid,
      output command_rebase,
      output command_seq,
      input command_refused,
      input command_late,
      input cleared,
      input commit_busy,
      input commit_armed,
      input commit_done,
      input highest_valid,
      input highest,
      input boundary,
      input epoch
  );

  modport tables(
      input access_valid,
      input access_op,
      input access_model,
      input access_index,
      input access_write_model,
      input access_write_map,
      output access_done,
      output access_refused,
      output access_read_model,
      output access_read_map,
      input command_valid,
      input command_rebase,
      input command_seq,
      output command_refused,
      output command_late,
      output cleared,
      output commit_busy,
      output commit_armed,
      output commit_done,
      output highest_valid,
      output highest,
      output boundary,
      output epoch
  );
endinterface
