// =============================================================================
// cpr_fdw_tables.sv : context map, antenna model, lookups and commits
// =============================================================================

module cpr_fdw_tables
  import cpr_fdw_pkg::*;
#(
    parameter int MAP_DEPTH   = MAP_ENTRIES,
    parameter int MODEL_DEPTH = ANTENNAS
) (
    input logic                    clk,
    input logic                    rst_n,
    input config_t                 cfg,
          cpr_fdw_lookup_if.tables lookup,
          cpr_fdw_model_if.tables  model,
          cpr_fdw_table_if.tables  table_bus
);

  // ---------------------------------------------------------------------------
  // Commit state
  // ---------------------------------------------------------------------------
  logic   cleared;
  logic   copy_idle;
  logic   active;
  logic   busy;
  logic   copying;
  logic   lookup_seq_error;
  logic   lookup_stale;
  logic   lookup_copy;
  epoch_t lookup_epoch;
  logic   unmapped_valid;
  logic   decide_copy_q;

  cpr_fdw_tables_commit u_commit (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .cleared         (cleared),
      .lookup_valid    (lookup.req_valid),
      .lookup_seq      (lookup.req_seq),
      .lookup_seq_error(lookup_seq_error),
      .lookup_stale    (lookup_stale),
      .lookup_copy     (lookup_copy),
      .lookup_epoch    (lookup_epoch),
      .unmapped_valid  (unmapped_valid),
      .unmapped_copy   (decide_copy_q),
      .done_valid      (model.done),
      .done_copy       (model.done_copy),
      .command_valid   (table_bus.command_valid),
      .command_rebase  (table_bus.command_rebase),
      .command_seq     (table_bus.command_seq),
      .command_refused (table_bus.command_refused),
      .command_late    (table_bus.command_late),
      .copy_idle       (copy_idle),
      .active          (active),
      .busy            (busy),
      .armed           (table_bus.commit_armed),
      .copying         (copying),
      .commit_done     (table_bus.commit_done),
      .highest_valid   (table_bus.highest_valid),
      .highest         (table_bus.highest),
      .boundary        (table_bus.boundary),
      .epoch           (table_bus.epoch)
  );

  assign table_bus.cleared = cleared;
  assign table_bus.commit_busy = busy;

  // ---------------------------------------------------------------------------
  // Stores
  // ---------------------------------------------------------------------------
  map_entry_t   map_data    [2];
  model_entry_t model_data  [2];
  logic         lookup_read;

  // The map is not read while the clear runs, and the header is unmapped
  assign lookup_read = lookup.req_valid && cleared;

  cpr_fdw_tables_store #(
      .MAP_DEPTH  (MAP_DEPTH),
      .MODEL_DEPTH(MODEL_DEPTH)
  ) u_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active),
      .busy              (busy),
      .copying           (copying),
      .lookup_read       (lookup_read),
      .lookup_copy       (lookup_copy),
      .lookup_index      ({lookup.req_source, lookup.req_group}),
      .model_read        (model.read_valid),
      .model_copy        (model.read_copy),
      .model_antenna     (model.read_antenna),
      .map_data          (map_data),
      .model_data        (model_data),
      .access_valid      (table_bus.access_valid),
      .access_op         (table_bus.access_op),
      .access_model      (table_bus.access_model),
      .access_index      (table_bus.access_index),
      .access_write_model(table_bus.access_write_model),
      .access_write_map  (table_bus.access_write_map),
      .access_done       (table_bus.access_done),
      .access_refused    (table_bus.access_refused),
      .access_read_model (table_bus.access_read_model),
      .access_read_map   (table_bus.access_read_map),
      .cleared           (cleared),
      .copy_idle         (copy_idle)
  );

  // ---------------------------------------------------------------------------
  // Lookup, stage one: sequence decision and map read
  // ---------------------------------------------------------------------------
  logic           decide_valid_q;
  lookup_result_e decide_result_q;
  logic           decide_map_check_q;
  epoch_t         decide_epoch_q;
  lookup_result_e decide_result;

  always_comb begin
    if (lookup_seq_error) begin
      decide_result = LOOKUP_SEQ_ERROR;
    end else if (lookup_stale) begin
      decide_result = LOOKUP_STALE;
    end else if (!cleared) begin
      decide_result = LOOKUP_UNMAPPED;
    end else begin
      decide_result = LOOKUP_ACCEPTED;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_valid_q <= 1'b0;
    end else begin
      decide_valid_q <= lookup.req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup.req_valid) begin
      decide_result_q    <= decide_result;
      decide_map_check_q <= (decide_result == LOOKUP_ACCEPTED);
      decide_copy_q      <= lookup_copy;
      decide_epoch_q     <= lookup_epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup, stage two: map entry and its checks
  // ---------------------------------------------------------------------------
  // The entry is checked at the RAM output, so an unmapped header leaves the
  // in-flight count at the edge after its lookup and never holds the idle
  // count.
  map_entry_t                      decide_entry;
  logic           [ANTENNA_BITS:0] antenna_end;
  logic                            decide_unmapped;
  logic                            entry_valid_q;
  lookup_result_e                  entry_result_q;
  logic                            entry_copy_q;
  epoch_t                          entry_epoch_q;
  antenna_t                        entry_first_antenna_q;
  frequency_t                      entry_frequency_q;

  assign decide_entry = map_data[decide_copy_q];
  assign antenna_end = {1'b0, decide_entry.first_antenna}
                     + ((ANTENNA_BITS + 1)'(1) << cfg.antennas_log2);
  assign decide_unmapped = decide_map_check_q
                        && (!decide_entry.valid || (antenna_end > (ANTENNA_BITS + 1)'(MODEL_DEPTH)));
  assign unmapped_valid = decide_valid_q && decide_unmapped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= decide_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_valid_q) begin
      entry_result_q        <= decide_unmapped ? LOOKUP_UNMAPPED : decide_result_q;
      entry_copy_q          <= decide_copy_q;
      entry_epoch_q         <= decide_epoch_q;
      entry_first_antenna_q <= decide_entry.first_antenna;
      entry_frequency_q     <= decide_entry.frequency;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup, stage three: response
  // ---------------------------------------------------------------------------
  logic           response_valid_q;
  lookup_result_e response_result_q;
  epoch_t         response_epoch_q;
  antenna_t       response_first_antenna_q;
  logic           response_copy_q;
  frequency_t     response_frequency_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= entry_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid_q) begin
      response_result_q        <= entry_result_q;
      response_copy_q          <= entry_copy_q;
      response_epoch_q         <= entry_epoch_q;
      response_first_antenna_q <= entry_first_antenna_q;
      response_frequency_q     <= entry_frequency_q;
    end
  end

  assign lookup.rsp_valid = response_valid_q;
  assign lookup.rsp_result = response_result_q;
  assign lookup.rsp_copy = response_copy_q;
  assign lookup.rsp_epoch = response_epoch_q;
  assign lookup.rsp_first_antenna = response_first_antenna_q;
  assign lookup.rsp_frequency = response_frequency_q;

  // ---------------------------------------------------------------------------
  // Model reads of the weight path
  // ---------------------------------------------------------------------------
  logic         model_pending_q;
  logic         model_pending_copy_q;
  logic         model_valid_q;
  model_entry_t model_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_pending_q <= 1'b0;
      model_valid_q   <= 1'b0;
    end else begin
      model_pending_q <= model.read_valid;
      model_valid_q   <= model_pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (model.read_valid) begin
      model_pending_copy_q <= model.read_copy;
    end
  end

  always_ff @(posedge clk) begin
    if (model_pending_q) begin
      model_entry_q <= model_data[model_pending_copy_q];
    end
  end

  assign model.entry_valid = model_valid_q;
  assign model.entry = model_entry_q;

endmodule
