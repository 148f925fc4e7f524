// =============================================================================
// cpr_fdw_tables_commit.sv : sequence state, commits, epochs and swap
// =============================================================================

module cpr_fdw_tables_commit
  import cpr_fdw_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  config_t cfg,
    input  logic    cleared,
    input  logic    lookup_valid,
    input  seq_t    lookup_seq,
    output logic    lookup_seq_error,
    output logic    lookup_stale,
    output logic    lookup_copy,
    output epoch_t  lookup_epoch,
    input  logic    unmapped_valid,
    input  logic    unmapped_copy,
    input  logic    done_valid,
    input  logic    done_copy,
    input  logic    command_valid,
    input  logic    command_rebase,
    input  seq_t    command_seq,
    output logic    command_refused,
    output logic    command_late,
    input  logic    copy_idle,
    output logic    active,
    output logic    busy,
    output logic    armed,
    output logic    copying,
    output logic    commit_done,
    output logic    highest_valid,
    output seq_t    highest,
    output seq_t    boundary,
    output epoch_t  epoch
);

  localparam int FLIGHT_BITS = 8;

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_ARMED,
    COMMIT_RETIRING,
    COMMIT_COPYING
  } commit_state_e;

  typedef logic [FLIGHT_BITS-1:0] flight_t;

  // The lag, jump and idle fields are the only ones read here
  logic unused_config;
  assign unused_config = ^{
    cfg.version,
    cfg.size,
    cfg.antennas_log2,
    cfg.channels_log2,
    cfg.shift,
    cfg.channel_step
  };

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  commit_state_e                 state_q;
  logic                          active_q;
  epoch_t                        epoch_q;
  logic                          highest_valid_q;
  seq_t                          highest_q;
  seq_t                          boundary_q;
  logic                          retired_valid_q;
  seq_t                          retired_q;
  logic                          commit_done_q;
  logic          [IDLE_BITS-1:0] idle_q;
  flight_t                       flight_q                 [2];

  // ---------------------------------------------------------------------------
  // Lookup decision
  // ---------------------------------------------------------------------------
  logic signed   [ SEQ_BITS-1:0] highest_distance;
  logic signed   [ SEQ_BITS-1:0] retired_distance;
  logic signed   [ SEQ_BITS-1:0] boundary_distance;
  logic signed   [ SEQ_BITS-1:0] highest_retired_distance;
  logic signed   [ SEQ_BITS-1:0] jump_limit;
  logic signed   [ SEQ_BITS-1:0] lag_limit;
  logic                          pending;
  logic                          take_shadow;
  logic                          lookup_counted;
  logic                          highest_moves;
  seq_t                          highest_after;
  logic                          highest_valid_after;
  logic signed   [ SEQ_BITS-1:0] retired_distance_after;

  assign highest_distance = seq_diff(lookup_seq, highest_q);
  assign retired_distance = seq_diff(lookup_seq, retired_q);
  assign boundary_distance = seq_diff(lookup_seq, boundary_q);
  assign highest_retired_distance = seq_diff(highest_q, retired_q);
  assign jump_limit = signed'(SEQ_BITS'(cfg.jump));
  assign lag_limit = signed'(SEQ_BITS'(cfg.lag));

  assign lookup_seq_error = highest_valid_q
                         && ((highest_distance > jump_limit) || (highest_distance < -BACK_LIMIT));
  assign lookup_stale = retired_valid_q && (retired_distance < 0);

  assign pending = (state_q == COMMIT_ARMED) || (state_q == COMMIT_RETIRING);
  assign take_shadow = pending && (boundary_distance >= 0);
  assign lookup_copy = active_q ^ take_shadow;
  assign lookup_epoch = epoch_q + EPOCH_BITS'(take_shadow);

  assign lookup_counted = lookup_valid && cleared && !lookup_seq_error && !lookup_stale;

  // H after the lookup of this edge, which a command of the same edge sees
  assign highest_moves = lookup_valid && !lookup_seq_error
                      && (!highest_valid_q || (highest_distance > 0));
  assign highest_after = highest_moves ? lookup_seq : highest_q;
  assign highest_valid_after = highest_valid_q || (lookup_valid && !lookup_seq_error);
  assign retired_distance_after = highest_moves ? retired_distance : highest_retired_distance;

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  logic                       command_accepted;
  logic                       command_blocked;
  logic                       command_far;
  logic                       rebase;
  logic signed [SEQ_BITS-1:0] command_jump;
  logic signed [SEQ_BITS-1:0] command_distance;
  seq_t                       armed_boundary;

  // Refusal looks at the state before the edge, the arm at H after the lookup
  assign command_jump = seq_diff(command_seq, highest_q);
  assign command_far = !command_rebase && highest_valid_q && (command_jump > jump_limit);
  assign command_blocked = (state_q == COMMIT_RETIRING) || (state_q == COMMIT_COPYING)
                        || ((state_q == COMMIT_ARMED) && !command_rebase);

  assign command_refused = command_valid && (command_blocked || command_far || !cleared);
  assign command_accepted = command_valid && !command_refused;
  assign rebase = command_rebase || !highest_valid_after;
  assign command_distance = seq_diff(command_seq, highest_after);
  assign command_late = command_accepted && !rebase && (command_distance <= 0);
  assign armed_boundary = command_late ? highest_after + 1'b1 : command_seq;

  // ---------------------------------------------------------------------------
  // Retirement and swap
  // ---------------------------------------------------------------------------
  logic                       retire_by_lookup;
  logic                       retire_by_idle;
  logic                       retire;
  logic                       swap;
  logic                       finish;
  logic signed [SEQ_BITS-1:0] boundary_ahead;
  logic                       idle_restart;
  logic                       idle_hold;
  logic                       idle_reach;

  assign boundary_ahead = seq_diff(boundary_q, highest_q);
  assign retire_by_lookup = lookup_valid && !lookup_seq_error && (boundary_distance >= lag_limit);
  assign retire_by_idle = idle_reach && (boundary_ahead <= 1);

  // A re-base of an armed commit replaces it, even on the edge it would retire
  assign retire = (state_q == COMMIT_ARMED) && (retire_by_lookup || retire_by_idle)
               && !command_accepted;

  // A lookup of this edge that still takes the active copy holds the swap too
  assign swap = (state_q == COMMIT_RETIRING)
             && (flight_q[active_q] == '0)
             && !(lookup_counted && (lookup_copy == active_q));
  assign finish = (state_q == COMMIT_COPYING) && copy_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= COMMIT_IDLE;
      active_q        <= 1'b0;
      epoch_q         <= '0;
      boundary_q      <= '0;
      retired_q       <= '0;
      retired_valid_q <= 1'b0;
      commit_done_q   <= 1'b0;
    end else begin
      commit_done_q <= finish;

      case (state_q)
        COMMIT_IDLE: begin
          if (command_accepted) begin
            state_q    <= COMMIT_ARMED;
            boundary_q <= armed_boundary;
          end
        end
        COMMIT_ARMED: begin
          if (command_accepted) begin
            boundary_q <= armed_boundary;
          end else if (retire) begin
            state_q   <= COMMIT_RETIRING;
            retired_q <= boundary_q;
          end
        end
        COMMIT_RETIRING: begin
          if (swap) begin
            state_q  <= COMMIT_COPYING;
            active_q <= !active_q;
            epoch_q  <= epoch_q + 1'b1;
          end
        end
        default: begin
          if (finish) begin
            state_q <= COMMIT_IDLE;
          end
        end
      endcase

      // R is kept until H runs K past it
      if (command_accepted && rebase) begin
        retired_valid_q <= 1'b0;
      end else if (retire) begin
        retired_valid_q <= 1'b1;
      end else if (retired_distance_after > BACK_LIMIT) begin
        retired_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Highest sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      highest_valid_q <= 1'b0;
      highest_q       <= '0;
    end else if (command_accepted && rebase) begin
      highest_valid_q <= 1'b1;
      highest_q       <= command_seq - 1'b1;
    end else if (highest_moves) begin
      highest_valid_q <= 1'b1;
      highest_q       <= lookup_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Idle time
  // ---------------------------------------------------------------------------
  // A lookup found unmapped on this edge was never in flight, so it does not
  // hold the count. The count runs whether or not a commit is armed.
  assign idle_restart = lookup_valid && !lookup_seq_error;
  assign idle_hold = flight_q[active_q]
                   != FLIGHT_BITS'(unmapped_valid && (unmapped_copy == active_q));
  assign idle_reach = (cfg.idle != '0) && !idle_restart && !idle_hold
                   && (idle_q >= cfg.idle - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else if (idle_restart || idle_hold) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Packets in flight per copy
  // ---------------------------------------------------------------------------
  // A lookup is counted before its map entry is known, and taken back when
  // the entry makes it unmapped, so that the swap never runs ahead of it.
  for (genvar copy = 0; copy < 2; copy++) begin : g_flight
    logic increment;
    logic unmapped_decrement;
    logic done_decrement;

    assign increment = lookup_counted && (lookup_copy == 1'(copy));
    assign unmapped_decrement = unmapped_valid && (unmapped_copy == 1'(copy));
    assign done_decrement = done_valid && (done_copy == 1'(copy));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flight_q[copy] <= '0;
      end else if (increment || unmapped_decrement || done_decrement) begin
        flight_q[copy] <= flight_q[copy]
                        + FLIGHT_BITS'(increment)
                        - FLIGHT_BITS'(unmapped_decrement)
                        - FLIGHT_BITS'(done_decrement);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign active = active_q;
  assign busy = (state_q != COMMIT_IDLE);
  assign armed = (state_q == COMMIT_ARMED);
  assign copying = (state_q == COMMIT_COPYING);
  assign commit_done = commit_done_q;
  assign highest_valid = highest_valid_q;
  assign highest = highest_q;
  assign boundary = boundary_q;
  assign epoch = epoch_q;

endmodule
