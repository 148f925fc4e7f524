// =============================================================================
// cpr_dd_tables_commit.sv : highest sequence, commits, swaps and flight counts
// =============================================================================

module cpr_dd_tables_commit
  import cpr_dd_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  config_t cfg,
    input  logic    cleared,
    input  logic    lookup_valid,
    input  seq_t    lookup_seq,
    output logic    lookup_seq_error,
    output logic    lookup_copy,
    output logic    lookup_read,
    output logic    lookup_counted,
    input  logic    takeback_valid,
    input  logic    takeback_copy,
    input  logic    ingress_release_valid,
    input  logic    ingress_release_copy,
    input  logic    bins_release_valid,
    input  logic    bins_release_copy,
    input  logic    restart_request,
    input  logic    command_valid,
    input  logic    command_rebase,
    input  logic    command_commit,
    input  seq_t    command_seq,
    output logic    command_done,
    output logic    command_refused,
    output logic    command_late,
    input  logic    running,
    input  seq_t    newest,
    input  seq_t    next_output,
    input  logic    copy_idle,
    output logic    map_active,
    output logic    slope_active,
    output logic    map_pending,
    output logic    slope_pending,
    output logic    busy,
    output logic    armed,
    output logic    early,
    output logic    highest_valid,
    output seq_t    highest,
    output seq_t    boundary,
    output epoch_t  epoch,
    output logic    commit_arm,
    output logic    late_commit_event,
    output logic    refused_event,
    output logic    early_commit_event,
    output logic    commit_done_event
);

  localparam int FLIGHT_BITS = 8;

  typedef logic [FLIGHT_BITS-1:0] flight_t;

  // The jump limit is the only field read here
  logic unused_config;
  assign unused_config = ^{
    cfg.version,
    cfg.size,
    cfg.inputs_log2,
    cfg.channels_log2,
    cfg.power_shift,
    cfg.norm_shift,
    cfg.mean_rate,
    cfg.d0,
    cfg.klim,
    cfg.input_stop,
    cfg.thresh,
    cfg.run_max,
    cfg.scales,
    cfg.enable
  };

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic    map_active_q;
  logic    slope_active_q;
  logic    map_pending_q;
  logic    slope_pending_q;
  logic    busy_q;
  logic    early_q;
  epoch_t  epoch_q;
  logic    highest_valid_q;
  seq_t    highest_q;
  seq_t    boundary_q;
  flight_t flight_q        [2];
  flight_t flight_next     [2];

  // ---------------------------------------------------------------------------
  // Command held until the clear has finished
  // ---------------------------------------------------------------------------
  logic    held_q;
  logic    held_rebase_q;
  logic    held_commit_q;
  seq_t    held_seq_q;
  logic    take;
  logic    take_rebase;
  logic    take_commit;
  seq_t    take_seq;

  assign take        = cleared && (command_valid || held_q);
  assign take_rebase = held_q ? held_rebase_q : command_rebase;
  assign take_commit = held_q ? held_commit_q : command_commit;
  assign take_seq    = held_q ? held_seq_q : command_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (take) begin
      held_q <= 1'b0;
    end else if (command_valid) begin
      held_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (command_valid && !held_q) begin
      held_rebase_q <= command_rebase;
      held_commit_q <= command_commit;
      held_seq_q    <= command_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup against H
  // ---------------------------------------------------------------------------
  logic signed [SEQ_BITS-1:0] highest_distance;
  logic signed [SEQ_BITS-1:0] jump_limit;
  logic                       take_shadow;
  logic                       highest_moves;
  logic                       restart;
  logic                       highest_valid_after;
  seq_t                       highest_after;

  assign highest_distance = seq_diff(lookup_seq, highest_q);
  assign jump_limit = signed'(SEQ_BITS'(cfg.jump));

  assign lookup_seq_error = lookup_valid && highest_valid_q
                         && ((highest_distance > jump_limit) || (highest_distance < -BACK_LIMIT));
  assign take_shadow = map_pending_q && (seq_diff(lookup_seq, boundary_q) >= 0);
  assign lookup_copy = map_active_q ^ take_shadow;

  // The map is read only once the clear has finished, and only a packet
  // whose map entry is read can be in flight
  assign lookup_read = lookup_valid && !lookup_seq_error && cleared;

  // A packet before the boundary looked up after bin B - 1 closed can only be
  // late. It is not counted, so a lagging source never holds the map swap.
  logic lookup_exempt;

  assign lookup_exempt = map_pending_q && running && (seq_diff(
      newest, boundary_q - 1'b1
  ) >= 0) && (seq_diff(
      lookup_seq, boundary_q
  ) < 0);
  assign lookup_counted = lookup_read && !lookup_exempt;

  // A restart of this edge comes after its lookup and unsets H again
  assign restart = restart_request || (take && take_rebase);
  assign highest_moves = lookup_valid && !lookup_seq_error
                      && (!highest_valid_q || (highest_distance > 0));
  assign highest_valid_after = !restart && (highest_valid_q || highest_moves);
  assign highest_after = restart ? '0 : highest_moves ? lookup_seq : highest_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      highest_valid_q <= 1'b0;
      highest_q       <= '0;
    end else begin
      highest_valid_q <= highest_valid_after;
      highest_q       <= highest_after;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit arm, after the lookup and the restart of the same edge
  // ---------------------------------------------------------------------------
  logic                       arm;
  logic                       immediate;
  logic signed [SEQ_BITS-1:0] arm_distance;
  logic                       late;
  seq_t                       arm_boundary;

  assign command_done = take;
  assign command_refused = take && take_commit && busy_q;
  assign arm = take && take_commit && !busy_q;
  assign immediate = arm && !highest_valid_after;
  assign arm_distance = seq_diff(take_seq, highest_after);
  assign late = arm && highest_valid_after && (arm_distance <= 0);
  assign arm_boundary = late ? highest_after + 1'b1 : take_seq;
  assign command_late = late;

  // ---------------------------------------------------------------------------
  // Swaps
  // ---------------------------------------------------------------------------
  logic map_swap_due;
  logic slope_swap_due;
  logic map_swap_early;
  logic slope_swap_early;
  logic map_swap;
  logic slope_swap;
  logic finish;

  // Bin B - 1 closed, and the count after this edge's lookups and releases
  assign map_swap_due = map_pending_q && running && (seq_diff(
      newest, boundary_q - 1'b1
  ) >= 0) && (flight_next[map_active_q] == '0);
  assign slope_swap_due = slope_pending_q && running && (seq_diff(next_output, boundary_q) >= 0);

  // A restart takes every swap still pending, early unless it is due anyway
  assign map_swap_early = restart && map_pending_q && !map_swap_due;
  assign slope_swap_early = restart && slope_pending_q && !slope_swap_due;

  assign map_swap = map_swap_due || map_swap_early || immediate;
  assign slope_swap = slope_swap_due || slope_swap_early || immediate;
  assign finish = busy_q && !map_pending_q && !slope_pending_q && copy_idle;

  logic arm_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
    end else begin
      arm_q <= arm;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_active_q    <= 1'b0;
      slope_active_q  <= 1'b0;
      map_pending_q   <= 1'b0;
      slope_pending_q <= 1'b0;
      busy_q          <= 1'b0;
      early_q         <= 1'b0;
      epoch_q         <= '0;
      boundary_q      <= '0;
    end else begin
      if (arm) begin
        boundary_q <= arm_boundary;
        busy_q     <= 1'b1;
        early_q    <= 1'b0;
      end else if (finish) begin
        busy_q <= 1'b0;
      end

      if (map_swap_early || slope_swap_early) begin
        early_q <= 1'b1;
      end

      if (map_swap) begin
        map_active_q  <= !map_active_q;
        map_pending_q <= 1'b0;
      end else if (arm) begin
        map_pending_q <= 1'b1;
      end

      if (slope_swap) begin
        slope_active_q  <= !slope_active_q;
        slope_pending_q <= 1'b0;
        epoch_q         <= epoch_q + 1'b1;
      end else if (arm) begin
        slope_pending_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Packets in flight per map copy
  // ---------------------------------------------------------------------------
  // A lookup counts from its request, before its entry is known, and an
  // unmapped one is taken back when the entry is read. The ingress and the
  // bins may both release on one edge.
  for (genvar copy = 0; copy < 2; copy++) begin : g_flight
    logic increment;
    logic takeback_decrement;
    logic ingress_decrement;
    logic bins_decrement;

    assign increment = lookup_counted && (lookup_copy == 1'(copy));
    assign takeback_decrement = takeback_valid && (takeback_copy == 1'(copy));
    assign ingress_decrement = ingress_release_valid && (ingress_release_copy == 1'(copy));
    assign bins_decrement = bins_release_valid && (bins_release_copy == 1'(copy));

    assign flight_next[copy] = flight_q[copy]
                             + FLIGHT_BITS'(increment)
                             - FLIGHT_BITS'(takeback_decrement)
                             - FLIGHT_BITS'(ingress_decrement)
                             - FLIGHT_BITS'(bins_decrement);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flight_q[copy] <= '0;
      end else begin
        flight_q[copy] <= flight_next[copy];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and events
  // ---------------------------------------------------------------------------
  assign map_active = map_active_q;
  assign slope_active = slope_active_q;
  assign map_pending = map_pending_q;
  assign slope_pending = slope_pending_q;
  assign busy = busy_q;
  assign armed = map_pending_q || slope_pending_q;
  assign early = early_q;
  assign highest_valid = highest_valid_q;
  assign highest = highest_q;
  assign boundary = boundary_q;
  assign epoch = epoch_q;
  assign commit_arm = arm_q;

  assign late_commit_event = late;
  assign refused_event = command_refused;
  assign early_commit_event = map_swap_early || slope_swap_early;
  assign commit_done_event = finish;

endmodule
