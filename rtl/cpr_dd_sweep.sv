// =============================================================================
// cpr_dd_sweep.sv : due outputs, skips and dedispersion passes
// =============================================================================

module cpr_dd_sweep
  import cpr_dd_pkg::*;
#(
    parameter int CHANNELS  = 256,
    parameter int BANKS     = 32,
    parameter int TRIALS    = 64,
    parameter int RING_BINS = 512
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only D0 and KLIM are used here
    input config_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic restart,
    cpr_dd_window_if.sweep window,
    cpr_dd_commit_if.sweep commit,
    cpr_dd_slope_if.sweep slopes,
    cpr_dd_store_if.sweep store,
    cpr_dd_result_if.sweep results,
    output events_t events
);

  localparam int GROUPS = CHANNELS / BANKS;
  // The header's group field of the package has the same name
  /* verilator lint_off VARHIDDEN */
  localparam int GROUP_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  /* verilator lint_on VARHIDDEN */
  localparam int ADDRESS_BITS = $clog2(RING_BINS * GROUPS);
  localparam int TRIAL_BITS = $clog2(TRIALS);
  localparam int SUM_BITS = VALUE_BITS + $clog2(CHANNELS);
  localparam int SLOT_BITS = $clog2(RING_BINS);
  localparam int EVENT_DEPTH = 16;

  typedef logic [GROUP_BITS-1:0] group_t;
  typedef logic [TRIAL_BITS-1:0] trial_t;
  typedef logic [SLOT_BITS-1:0] slot_t;

  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_LOAD,
    PASS_ISSUE,
    PASS_DRAIN
  } pass_state_e;

  localparam group_t LAST_GROUP = group_t'(GROUPS - 1);
  localparam trial_t LAST_TRIAL = trial_t'(TRIALS - 1);

  if (TRIALS != 2 ** TRIAL_BITS || TRIALS < 2) begin : g_bad_trials
    $error("cpr_dd_sweep: %0d trials is not a power of two", TRIALS);
  end

  if (GROUPS * BANKS != CHANNELS || GROUPS != 2 ** $clog2(GROUPS)) begin : g_bad_groups
    $error("cpr_dd_sweep: %0d channels do not split into groups of %0d", CHANNELS, BANKS);
  end

  // ---------------------------------------------------------------------------
  // Next output
  // ---------------------------------------------------------------------------
  // The next output is loaded from the origin once, in the first cycle of a
  // run, and from then on only advances.
  logic                       started_q;
  seq_t                       next_output_q;
  seq_t                       next_output;
  logic                       hold_q;
  logic                       due_q;
  logic                       skip_take;
  logic                       pass_done;
  seq_t                       skip_count;
  logic signed [SEQ_BITS-1:0] due_distance;
  logic signed [SEQ_BITS-1:0] clean_distance;

  assign next_output = !window.running ? '0 : started_q ? next_output_q : window.origin;
  assign commit.next_output = next_output;
  assign window.reader = next_output;

  assign skip_count = seq_t'(seq_diff(window.skip_floor, next_output_q));
  assign skip_take = started_q && window.running && window.skip_request && !restart && (seq_diff(
      window.skip_floor, next_output_q
  ) > 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      next_output_q <= '0;
    end else if (restart || !window.running) begin
      started_q     <= 1'b0;
      next_output_q <= '0;
    end else if (!started_q) begin
      started_q     <= 1'b1;
      next_output_q <= window.origin;
    end else if (skip_take) begin
      next_output_q <= window.skip_floor;
    end else if (pass_done) begin
      next_output_q <= next_output_q + 1'b1;
    end
  end

  // Due once bins t .. t + KLIM are closed and clean. The test is a cycle
  // old, so it is not used in the cycle after the next output moves.
  assign due_distance   = seq_diff(window.newest, next_output_q);
  assign clean_distance = seq_diff(window.cleared, next_output_q + SEQ_BITS'(cfg.klim));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_q  <= 1'b0;
      hold_q <= 1'b1;
    end else begin
      due_q <= started_q && window.running && (due_distance >= SEQ_BITS'(cfg.klim))
            && (clean_distance > 0);
      hold_q <= restart || !started_q || skip_take || pass_done;
    end
  end

  // ---------------------------------------------------------------------------
  // Incomplete outputs
  // ---------------------------------------------------------------------------
  // When bin b is reported clean, every bin up to b has been, so output
  // b - KLIM is incomplete exactly when the newest incomplete bin so far is
  // not older than it. The flag waits in a ring of one bit per output.
  logic incomplete_map_q  [RING_BINS];
  seq_t last_incomplete_q;
  logic last_valid_q;
  seq_t newest_incomplete;
  logic newest_valid;
  seq_t report_output;
  logic report_flag;

  assign newest_incomplete = window.walk_incomplete ? window.walk_bin : last_incomplete_q;
  assign newest_valid      = window.walk_incomplete || last_valid_q;
  assign report_output     = window.walk_bin - SEQ_BITS'(cfg.klim);
  assign report_flag       = newest_valid && (seq_diff(newest_incomplete, report_output) >= 0);

  // The newest incomplete bin is forgotten once it is out of reach, so it is
  // never compared across half the sequence space.
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      last_valid_q      <= 1'b0;
      last_incomplete_q <= '0;
    end else if (window.walk_valid) begin
      if (window.walk_incomplete) begin
        last_valid_q      <= 1'b1;
        last_incomplete_q <= window.walk_bin;
      end else if (seq_diff(window.walk_bin, last_incomplete_q) > SEQ_BITS'(cfg.klim)) begin
        last_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (window.walk_valid) begin
      incomplete_map_q[slot_t'(report_output)] <= report_flag;
    end
  end

  // ---------------------------------------------------------------------------
  // Slope fetch, one group ahead
  // ---------------------------------------------------------------------------
  pass_state_e state_q;
  group_t      group_q;
  trial_t      trial_q;
  logic        fetch;
  logic        fetch_busy;
  logic        start_ready;
  group_t      start_group;
  epoch_t      start_epoch;
  group_t      want_group;
  seq_t        want_output;
  logic        want_shadow;
  epoch_t      want_epoch;
  logic        have_start;

  // Past the last group, the next pass's first group for the following output
  always_comb begin
    want_group  = '0;
    want_output = next_output_q;
    case (state_q)
      PASS_LOAD: want_group = group_q;
      PASS_ISSUE: begin
        if (group_q != LAST_GROUP) begin
          want_group = group_q + 1'b1;
        end else begin
          want_output = next_output_q + 1'b1;
        end
      end
      PASS_DRAIN: want_output = next_output_q + 1'b1;
      default: ;
    endcase
  end

  assign want_shadow = commit.slope_pending && (seq_diff(want_output, commit.boundary) >= 0);
  assign want_epoch = commit.epoch + EPOCH_BITS'(want_shadow);
  assign have_start = start_ready && (start_group == want_group) && (start_epoch == want_epoch);
  assign fetch = started_q && window.running && !fetch_busy && !have_start && !restart
              && !skip_take;

  // ---------------------------------------------------------------------------
  // Pass control
  // ---------------------------------------------------------------------------
  logic                fill_free;
  logic                pass_start;
  logic                abort;
  logic                s1_valid_q;
  trial_t              s1_trial_q;
  logic                s1_first_q;
  logic                s1_last_q;
  logic                s1_free;
  logic                advance;
  logic                last_trial;
  logic                last_group;
  logic                step;
  logic                load;
  logic                clamped;
  epoch_t              pass_epoch_q;
  logic                pass_incomplete_q;
  logic   [TRIALS-1:0] clamp_q;

  assign abort = restart || skip_take;
  assign pass_start = (state_q == PASS_IDLE) && started_q && window.running && due_q && !hold_q
                   && fill_free && have_start && !abort;

  assign s1_free = !s1_valid_q || store.read_taken;
  assign advance = (state_q == PASS_ISSUE) && s1_free && !abort;
  assign last_trial = (trial_q == LAST_TRIAL);
  assign last_group = (group_q == LAST_GROUP);
  assign step = advance && !last_trial;
  assign load = !abort && (pass_start || ((state_q == PASS_LOAD) && have_start)
                        || (advance && last_trial && !last_group && have_start));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PASS_IDLE;
      group_q <= '0;
      trial_q <= '0;
    end else if (abort) begin
      state_q <= PASS_IDLE;
    end else begin
      case (state_q)
        PASS_IDLE: begin
          if (pass_start) begin
            state_q <= PASS_ISSUE;
            group_q <= '0;
            trial_q <= '0;
          end
        end
        PASS_LOAD: begin
          if (load) begin
            state_q <= PASS_ISSUE;
          end
        end
        PASS_ISSUE: begin
          if (advance) begin
            trial_q <= trial_q + 1'b1;
            if (last_trial) begin
              group_q <= group_q + 1'b1;
              if (last_group) begin
                state_q <= PASS_DRAIN;
              end else if (!load) begin
                state_q <= PASS_LOAD;
              end
            end
          end
        end
        default: begin
          if (pass_done) begin
            state_q <= PASS_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      pass_epoch_q      <= want_epoch;
      pass_incomplete_q <= incomplete_map_q[slot_t'(next_output_q)];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      clamp_q <= '0;
    end else if (advance && clamped) begin
      clamp_q[trial_q] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Running delays and read issue
  // ---------------------------------------------------------------------------
  cpr_dd_sweep_delay #(
      .BANKS           (BANKS),
      .GROUPS          (GROUPS),
      .GROUP_INDEX_BITS(GROUP_BITS),
      .RING_BINS       (RING_BINS),
      .ADDRESS_BITS    (ADDRESS_BITS)
  ) u_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .d0          (cfg.d0),
      .klim        (cfg.klim),
      .fetch       (fetch),
      .fetch_group (want_group),
      .fetch_shadow(want_shadow),
      .fetch_epoch (want_epoch),
      .cancel      (restart),
      .slope_read  (slopes.read),
      .slope_group (slopes.group),
      .slope_shadow(slopes.shadow),
      .slope_data  (slopes.slopes),
      .fetch_busy  (fetch_busy),
      .start_ready (start_ready),
      .start_group (start_group),
      .start_epoch (start_epoch),
      .load        (load),
      .step        (step),
      .clamped     (clamped),
      .issue       (advance),
      .output_slot (slot_t'(next_output_q)),
      .group       (group_q),
      .read_address(store.read_address)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= 1'b1;
    end else if (store.read_taken) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s1_trial_q <= trial_q;
      s1_first_q <= (group_q == '0);
      s1_last_q  <= last_group;
    end
  end

  assign store.read = s1_valid_q;

  // ---------------------------------------------------------------------------
  // Store latency
  // ---------------------------------------------------------------------------
  logic   [STORE_LATENCY-1:0] data_valid_q;
  trial_t                     data_trial_q [STORE_LATENCY];
  logic   [STORE_LATENCY-1:0] data_first_q;
  logic   [STORE_LATENCY-1:0] data_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      data_valid_q <= '0;
    end else begin
      data_valid_q <= {data_valid_q[STORE_LATENCY-2:0], s1_valid_q && store.read_taken};
    end
  end

  always_ff @(posedge clk) begin
    data_trial_q[0] <= s1_trial_q;
    data_first_q[0] <= s1_first_q;
    data_last_q[0]  <= s1_last_q;
    for (int stage = 1; stage < STORE_LATENCY; stage++) begin
      data_trial_q[stage] <= data_trial_q[stage-1];
      data_first_q[stage] <= data_first_q[stage-1];
      data_last_q[stage]  <= data_last_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Adder tree and result buffers
  // ---------------------------------------------------------------------------
  logic                                    sum_valid;
  trial_t                                  sum_trial;
  logic signed [             SUM_BITS-1:0] sum;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  logic        [$clog2(EVENT_DEPTH+1)-1:0] event_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cpr_dd_sweep_tree #(
      .BANKS     (BANKS),
      .TRIALS    (TRIALS),
      .TRIAL_BITS(TRIAL_BITS),
      .SUM_BITS  (SUM_BITS)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (data_valid_q[STORE_LATENCY-1]),
      .in_trial (data_trial_q[STORE_LATENCY-1]),
      .in_first (data_first_q[STORE_LATENCY-1]),
      .in_last  (data_last_q[STORE_LATENCY-1]),
      .in_data  (store.read_data),
      .sum_valid(sum_valid),
      .sum_trial(sum_trial),
      .sum      (sum)
  );

  assign pass_done = sum_valid && (sum_trial == LAST_TRIAL) && !abort;

  cpr_dd_sweep_results #(
      .TRIALS     (TRIALS),
      .TRIAL_BITS (TRIAL_BITS),
      .SUM_BITS   (SUM_BITS),
      .EVENT_DEPTH(EVENT_DEPTH)
  ) u_results (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_valid    (sum_valid && !abort),
      .write_trial    (sum_trial),
      .write_sum      (sum),
      .fill_free      (fill_free),
      .hand_over      (pass_done),
      .hand_time      (next_output_q),
      .hand_epoch     (pass_epoch_q),
      .hand_incomplete(pass_incomplete_q),
      .hand_clamped   (clamp_q),
      .skip           (skip_take),
      .skip_first     (next_output_q),
      .skip_count     (skip_count),
      .restart_event  (restart),
      .event_count    (event_count),
      .results        (results)
  );

  // ---------------------------------------------------------------------------
  // Counter events
  // ---------------------------------------------------------------------------
  logic signed [SEQ_BITS-1:0] due_left;
  logic        [         6:0] clamp_total;

  assign due_left = seq_diff(window.newest, next_output) - SEQ_BITS'(cfg.klim) + 1;

  always_comb begin
    clamp_total = '0;
    for (int trial = 0; trial < TRIALS; trial++) begin
      clamp_total = clamp_total + 7'(clamp_q[trial]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      if (pass_done) begin
        events.clamped <= clamp_total;
      end
      if (skip_take) begin
        events.skipped <= skip_count;
      end
      if (restart && window.running && (due_left > 0)) begin
        events.discarded_outputs <= seq_t'(due_left);
      end
    end
  end

endmodule
