// =============================================================================
// cpr_remap_check.sv : assertions bound to cpr_remap
// =============================================================================

module cpr_remap_check
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS   = 4,
    parameter int NUM_STREAMS = 64
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic           [NUM_PORTS-1:0] req_valid,
    input logic           [NUM_PORTS-1:0] req_ready,
    input logic           [NUM_PORTS-1:0] rsp_valid,
    input lookup_result_e                 rsp_result,
    input logic                           stage1_valid,
    input logic                           stage2_valid,
    input logic                           arm,
    input logic                           rebase,
    input logic                           retire_swap,
    input logic                           armed,
    input logic                           retire_ready,
    input seq_t                           boundary,
    input logic                           g_valid,
    input seq_t                           g,
    input logic                           clearing,
    input logic                           shadow_read,
    input logic                           shadow_write,
    input logic                           write_accept,
    input table_index_t                   access_index,
    input table_entry_t                   access_entry,
    input logic                           copy_write,
    input logic                           copying,
    input logic                           commit_idle,
    input logic                           access_valid,
    input logic                           access_done,
    input logic                           commit_valid,
    input logic                           commit_accepted,
    input logic                           commit_refused,
    input logic                           commit_done,
    input route_t                         active_record  [NUM_STREAMS],
    input route_t                         shadow_record  [NUM_STREAMS]
);

  localparam int CLEAR_CYCLES = TABLE_ENTRIES;
  localparam int LOOKUP_LATENCY = 3;

  // Edges since the release of reset, so that no history is taken across it
  int unsigned cycles_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < CLEAR_CYCLES + LOOKUP_LATENCY + 1) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup handshake
  // ---------------------------------------------------------------------------
  a_no_lookup_in_reset :
  assert property (@(posedge clk) !rst_n |-> (req_ready == '0));

  a_one_lookup_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_valid & req_ready));

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_response_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] && req_ready[port] |-> ##LOOKUP_LATENCY rsp_valid[port]);

    a_response_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_valid[port] |-> cycles_since_reset >= LOOKUP_LATENCY && $past(
        req_valid[port] && req_ready[port], LOOKUP_LATENCY
    ));
  end

  // ---------------------------------------------------------------------------
  // Table clear
  // ---------------------------------------------------------------------------
  a_clear_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      clearing == (cycles_since_reset < CLEAR_CYCLES));

  a_unrouted_during_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|rsp_valid) && (cycles_since_reset < CLEAR_CYCLES + LOOKUP_LATENCY)
      |-> rsp_result == LOOKUP_UNROUTED);

  a_access_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) access_done |-> !clearing);

  a_access_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) access_done |-> access_valid);

  a_access_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) access_done |=> !access_done);

  // ---------------------------------------------------------------------------
  // Commit ordering
  // ---------------------------------------------------------------------------
  a_arm_with_empty_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm |-> !stage1_valid && !stage2_valid && (req_ready == '0));

  a_retire_with_empty_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_swap |-> !stage1_valid && !stage2_valid && (req_ready == '0));

  a_retire_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n) retire_swap |-> armed);

  a_retire_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_swap |-> (cycles_since_reset >= 1 && $past(
      retire_ready, 1
  )) || (cycles_since_reset >= 2 && $past(
      retire_ready, 2
  )) || (cycles_since_reset >= 3 && $past(
      retire_ready, 3
  )));

  a_boundary_stable_while_armed :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && armed && $past(
      armed
  ) |-> $stable(
      boundary
  ));

  a_one_answer_per_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_accepted && commit_refused));

  logic commit_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_outstanding <= 1'b0;
    end else if (commit_valid) begin
      commit_outstanding <= 1'b1;
    end else if (commit_accepted || commit_refused) begin
      commit_outstanding <= 1'b0;
    end
  end

  a_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_accepted || commit_refused |-> commit_outstanding);

  a_done_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> !commit_idle || ($past(
      rst_n
  ) && ($past(
      retire_swap
  ) || $past(
      copying
  ))));

  // ---------------------------------------------------------------------------
  // Station sequence
  // ---------------------------------------------------------------------------
  a_g_forward :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && g_valid && $past(
      g_valid
  ) && !$past(
      arm && rebase
  ) |-> !seq_before(
      g, $past(g)
  ));

  a_g_stays_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $past(g_valid) |-> g_valid);

  // ---------------------------------------------------------------------------
  // Table copies and records
  // ---------------------------------------------------------------------------
  a_shadow_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(shadow_read && shadow_write));

  a_no_write_while_committing :
  assert property (@(posedge clk) disable iff (!rst_n) write_accept |-> commit_idle && !armed);

  a_copy_write_while_copying :
  assert property (@(posedge clk) disable iff (!rst_n) copy_write |-> copying);

  logic [$bits(route_t)*NUM_STREAMS-1:0] shadow_flat;
  logic                                  shadow_duplicate;
  logic                                  active_duplicate;

  always_comb begin
    shadow_duplicate = 1'b0;
    active_duplicate = 1'b0;
    for (int first = 0; first < NUM_STREAMS; first++) begin
      shadow_flat[first*$bits(route_t)+:$bits(route_t)] = shadow_record[first];
      for (int second = first + 1; second < NUM_STREAMS; second++) begin
        if (shadow_record[first].attached && shadow_record[second].attached
            && shadow_record[first].source == shadow_record[second].source
            && shadow_record[first].group == shadow_record[second].group) begin
          shadow_duplicate = 1'b1;
        end
        if (active_record[first].attached && active_record[second].attached
            && active_record[first].source == active_record[second].source
            && active_record[first].group == active_record[second].group) begin
          active_duplicate = 1'b1;
        end
      end
    end
  end

  a_one_stream_per_shadow_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_duplicate);

  a_one_stream_per_active_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !active_duplicate);

  a_shadow_stable_while_armed :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && armed |-> $stable(
      shadow_flat
  ));

  // ---------------------------------------------------------------------------
  // Entries per stream in the shadow copy
  // ---------------------------------------------------------------------------
  // Kept here from the accepted writes alone, so the records are checked
  // against an independent count. No stream may have two valid entries.
  logic         entry_valid   [TABLE_ENTRIES];
  stream_t      entry_stream  [TABLE_ENTRIES];
  int           entry_count   [  STREAMS_MAX];
  table_index_t entry_index   [  STREAMS_MAX];
  logic         records_match;
  logic         unused_fields;

  assign unused_fields = ^{access_entry.port, access_entry.dest, access_entry.reserved_30,
                           access_entry.reserved_23_18};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < TABLE_ENTRIES; index++) begin
        entry_valid[index] <= 1'b0;
      end
      for (int stream = 0; stream < STREAMS_MAX; stream++) begin
        entry_count[stream] <= 0;
      end
    end else if (write_accept) begin
      entry_valid[access_index]  <= access_entry.valid;
      entry_stream[access_index] <= access_entry.stream;
      if (entry_valid[access_index] && access_entry.valid
          && entry_stream[access_index] == access_entry.stream) begin
        entry_index[access_entry.stream] <= access_index;
      end else begin
        if (entry_valid[access_index]) begin
          entry_count[entry_stream[access_index]] <= entry_count[entry_stream[access_index]] - 1;
        end
        if (access_entry.valid) begin
          entry_count[access_entry.stream] <= entry_count[access_entry.stream] + 1;
          entry_index[access_entry.stream] <= access_index;
        end
      end
    end
  end

  always_comb begin
    records_match = 1'b1;
    for (int stream = NUM_STREAMS; stream < STREAMS_MAX; stream++) begin
      if (entry_count[stream] != 0) begin
        records_match = 1'b0;
      end
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      if (entry_count[stream] > 1
          || shadow_record[stream].attached != (entry_count[stream] == 1)
          || (shadow_record[stream].attached
              && {shadow_record[stream].source, shadow_record[stream].group}
                 != entry_index[stream])) begin
        records_match = 1'b0;
      end
    end
  end

  a_shadow_records_match_entries :
  assert property (@(posedge clk) disable iff (!rst_n) records_match);

endmodule
