// =============================================================================
// cpr_dd_search.sv : transient search over the dedispersed sums
// =============================================================================

module cpr_dd_search
  import cpr_dd_pkg::*;
#(
    parameter int CHANNELS = 256,
    parameter int TRIALS   = 64,
    parameter int WIDTHS   = 6
) (
    input logic clk,
    input logic rst_n,

    input config_t cfg,

    cpr_dd_result_if.search results,
    cpr_dd_record_if.search records,

    output events_t events
);

  localparam int TRIAL_BITS = $clog2(TRIALS);
  localparam int SUM_BITS = VALUE_BITS + $clog2(CHANNELS);
  localparam int BOXCAR_BITS = SUM_BITS + WIDTHS - 1;
  localparam int HIST = 2 ** (WIDTHS - 1) - 1;
  localparam int DEPTH_BITS = WIDTHS - 1;
  localparam int ROUNDS = (WIDTHS + 1) / 2;
  localparam int RECORD_TRIAL_BITS = 6;

  // ---------------------------------------------------------------------------
  // Row layout
  // ---------------------------------------------------------------------------
  // A trial's row is four RAM words. Word 0 holds the state and the newest
  // sums, words 1 to 3 only older sums, so a shift of the history moves bits
  // from a word into the next one up and never down.
  localparam int ROW_WORDS = 4;
  localparam int WORD_INDEX_BITS = $clog2(ROW_WORDS);
  localparam int STATE_BITS = $bits(record_t) + 2 + DEPTH_BITS;
  localparam int HISTORY_BITS = HIST * SUM_BITS;
  localparam int ROW_BITS = HISTORY_BITS + STATE_BITS;
  localparam int SPLIT_BITS = (ROW_BITS + ROW_WORDS - 1) / ROW_WORDS;
  localparam int STATE_WORD_MIN = STATE_BITS + SUM_BITS;
  localparam int WORD_BITS = (SPLIT_BITS > STATE_WORD_MIN) ? SPLIT_BITS : STATE_WORD_MIN;
  localparam int LINE_BITS = ROW_WORDS * WORD_BITS;
  localparam int HISTORY_MACRO_DEPTH = 256;

  typedef logic [TRIAL_BITS-1:0] trial_t;
  typedef logic [TRIAL_BITS:0] slot_t;
  typedef logic [WORD_INDEX_BITS-1:0] word_index_t;
  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic signed [SUM_BITS-1:0] sum_t;

  typedef struct packed {
    logic [LINE_BITS-ROW_BITS-1:0] pad;
    sum_t [HIST-1:0]               history;
    logic [DEPTH_BITS-1:0]         depth;
    logic                          skipped;
    logic                          open;
    record_t                       run;
  } row_t;

  typedef struct packed {
    logic [WORD_BITS-STATE_BITS-1:0] history;
    logic [DEPTH_BITS-1:0]           depth;
    logic                            skipped;
    logic                            open;
    record_t                         run;
  } state_word_t;

  localparam logic [DEPTH_BITS-1:0] DEPTH_FULL = DEPTH_BITS'(HIST);

  if (TRIALS < 2 || TRIALS > 2 ** RECORD_TRIAL_BITS || 2 ** TRIAL_BITS != TRIALS) begin : g_bad_trials
    $error("cpr_dd_search: TRIALS must be a power of two from 2 to 64");
  end

  assign events = '0;

  // Only the search settings are read, and a skip needs no count here
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg.version,
    cfg.size,
    cfg.inputs_log2,
    cfg.channels_log2,
    cfg.power_shift,
    cfg.norm_shift,
    cfg.mean_rate,
    cfg.d0,
    cfg.klim,
    cfg.jump,
    cfg.input_stop,
    cfg.scales,
    cfg.enable,
    results.skip_count
  };

  // ---------------------------------------------------------------------------
  // Trial schedule
  // ---------------------------------------------------------------------------
  // An event runs TRIALS + 1 slots of eight cycles. Trial s takes stages 0
  // to 15, from cycle 8s of the event, so each slot carries the first half
  // of one trial and the second half of the one before. The RAM is read in
  // phases 0 to 3, and written in phases 4 to 6 (history of this trial) and
  // 7 (state word of the trial before).
  localparam int SLOT_CYCLES = 8;
  localparam int PHASE_BITS = $clog2(SLOT_CYCLES);
  localparam int STAGE_READ = 0;
  localparam int STAGE_SUM = 1;
  localparam int STAGE_PIECES = 4;
  localparam int STAGE_BOXCAR = 5;
  localparam int STAGE_SCALE = 6;
  localparam int STAGE_RUN = STAGE_SCALE + ROUNDS + 1;
  localparam int STAGE_STATE_WRITE = 15;

  typedef logic [PHASE_BITS-1:0] phase_t;

  localparam slot_t LAST_SLOT = slot_t'(TRIALS);
  localparam phase_t LAST_PHASE = phase_t'(SLOT_CYCLES - 1);

  if (STAGE_RUN >= SLOT_CYCLES + STAGE_PIECES) begin : g_bad_rounds
    $error("cpr_dd_search: the run update must come before the next trial holds its row");
  end

  // ---------------------------------------------------------------------------
  // Event sequencing
  // ---------------------------------------------------------------------------
  // The rows are cleared once after reset, one word per cycle, before the
  // first event is taken. An event is taken in the last cycle of the one
  // before.
  logic                                    clearing;
  logic   [TRIAL_BITS+WORD_INDEX_BITS-1:0] clear_address;
  logic                                    busy;
  slot_t                                   slot;
  phase_t                                  phase;
  logic                                    last_step;
  logic                                    accept;

  assign last_step     = busy && slot == LAST_SLOT && phase == LAST_PHASE;
  assign results.ready = !clearing && (!busy || last_step);
  assign accept        = results.valid && results.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing      <= 1'b1;
      clear_address <= '0;
      busy          <= 1'b0;
      slot          <= '0;
      phase         <= '0;
    end else begin
      if (clearing) begin
        clear_address <= clear_address + 1'b1;
        if (clear_address == '1) begin
          clearing <= 1'b0;
        end
      end

      if (accept) begin
        busy  <= 1'b1;
        slot  <= '0;
        phase <= '0;
      end else if (busy) begin
        phase <= phase + 1'b1;
        if (phase == LAST_PHASE) begin
          slot <= slot + 1'b1;
          if (slot == LAST_SLOT) begin
            busy <= 1'b0;
          end
        end
      end
    end
  end

  // Stages of the trial of this slot and of the one before
  logic   early_valid;
  logic   late_valid;
  trial_t early_trial;
  trial_t late_trial;

  assign early_valid = busy && slot != LAST_SLOT;
  assign late_valid  = busy && slot != '0;
  assign early_trial = trial_t'(slot);
  assign late_trial  = trial_t'(slot - 1'b1);

  logic [2*SLOT_CYCLES-1:0] stage;

  always_comb begin
    for (int number = 0; number < SLOT_CYCLES; number++) begin
      stage[number]             = early_valid && phase == phase_t'(number);
      stage[number+SLOT_CYCLES] = late_valid && phase == phase_t'(number);
    end
  end

  // ---------------------------------------------------------------------------
  // Event and settings
  // ---------------------------------------------------------------------------
  // THRESH, RUN_MAX and the scales are sampled with the event, so a write
  // takes effect at the next event.
  result_kind_e              event_kind;
  logic                      event_buffer;
  seq_t                      event_time;
  epoch_t                    event_epoch;
  logic                      event_incomplete;
  logic         [TRIALS-1:0] event_clamped;
  figure_t                   event_thresh;
  run_length_t               event_run_max;
  scale_t       [WIDTHS-1:0] event_scales;
  logic                      pass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_kind <= RESULT_RESTART;
    end else if (accept) begin
      event_kind <= results.kind;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      event_buffer     <= results.buffer;
      event_time       <= results.output_time;
      event_epoch      <= results.epoch;
      event_incomplete <= results.incomplete;
      event_clamped    <= results.clamped;
      event_thresh     <= cfg.thresh;
      event_run_max    <= cfg.run_max;
      event_scales     <= cfg.scales[WIDTHS-1:0];
    end
  end

  assign pass                = event_kind == RESULT_PASS;

  // ---------------------------------------------------------------------------
  // Result buffer
  // ---------------------------------------------------------------------------
  assign results.read        = pass && stage[STAGE_READ];
  assign results.read_buffer = event_buffer;
  assign results.read_trial  = early_trial;
  assign results.done        = last_step && pass;
  assign results.done_buffer = event_buffer;

  // ---------------------------------------------------------------------------
  // History RAM
  // ---------------------------------------------------------------------------
  // Words 1, 2, 3 and 0 are read in phases 0 to 3. Only a pass rewrites the
  // history words, and every event rewrites the state word.
  logic                                         ram_enable;
  logic                                         ram_write;
  trial_t                                       ram_trial;
  word_index_t                                  ram_word;
  logic        [TRIAL_BITS+WORD_INDEX_BITS-1:0] ram_address;
  word_t                                        ram_write_data;
  word_t                                        ram_read_data;
  logic                                         history_read;
  logic                                         state_read;
  logic                                         history_write;
  logic                                         state_write;
  word_t                                        history_word;
  word_t                                        state_word_q;

  assign history_read  = pass && early_valid && phase < phase_t'(3);
  assign state_read    = early_valid && phase == phase_t'(3);
  assign history_write = pass && early_valid && phase >= phase_t'(4) && phase <= phase_t'(6);
  assign state_write   = stage[STAGE_STATE_WRITE];

  always_comb begin
    ram_trial = early_trial;
    ram_word  = '0;
    if (history_read) begin
      ram_word = word_index_t'(phase + 1'b1);
    end else if (history_write) begin
      ram_word = word_index_t'(phase - 3'd3);
    end else if (state_write) begin
      ram_trial = late_trial;
    end
  end

  assign ram_write      = clearing || history_write || state_write;
  assign ram_enable     = ram_write || history_read || state_read;
  assign ram_address    = clearing ? clear_address : {ram_trial, ram_word};
  assign ram_write_data = clearing ? '0 : state_write ? state_word_q : history_word;

  cpr_ram_sp #(
      .WIDTH      (WORD_BITS),
      .DEPTH      (TRIALS * ROW_WORDS),
      .MACRO_DEPTH(HISTORY_MACRO_DEPTH)
  ) u_history (
      .clk       (clk),
      .enable    (ram_enable),
      .write     (ram_write),
      .address   (ram_address),
      .write_data(ram_write_data),
      .read_data (ram_read_data)
  );

  // ---------------------------------------------------------------------------
  // Row capture
  // ---------------------------------------------------------------------------
  // Words 1 to 3 are kept until the history is written back. The state word
  // is kept with the trial's sum until the run update, which comes after the
  // next trial has started reading.
  word_t       history_q   [1:ROW_WORDS-1];
  state_word_t state_q;
  sum_t        state_sum_q;
  sum_t        sum;
  row_t        old_row;
  row_t        shifted_row;

  always_ff @(posedge clk) begin
    for (int word = 1; word < ROW_WORDS; word++) begin
      if (pass && stage[word]) begin
        history_q[word] <= ram_read_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage[STAGE_PIECES]) begin
      state_q     <= state_word_t'(ram_read_data);
      state_sum_q <= sum;
    end
  end

  // The state word comes from the RAM output in its first cycle and from
  // state_q after
  always_comb begin
    old_row = row_t'({
      history_q[3],
      history_q[2],
      history_q[1],
      (phase == phase_t'(STAGE_PIECES)) ? ram_read_data : word_t'(state_q)
    });
  end

  always_comb begin
    shifted_row            = old_row;
    shifted_row.history[0] = sum;
    for (int index = 1; index < HIST; index++) begin
      shifted_row.history[index] = old_row.history[index-1];
    end
  end

  assign history_word = shifted_row[WORD_BITS*word_index_t'(phase-3'd3)+:WORD_BITS];

  // ---------------------------------------------------------------------------
  // Boxcars and best width
  // ---------------------------------------------------------------------------
  logic        [     ROUNDS-1:0] scale_round;
  figure_t                       best_figure;
  logic signed [BOXCAR_BITS-1:0] best_boxcar;
  width_code_t                   best_code;

  // The rounds come from a register loaded a stage early, so the decode of
  // slot and phase stays out of the multiplier path. Stage n + 1 always
  // follows stage n in the next cycle, and no event is taken in between.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_round <= '0;
    end else begin
      for (int round = 0; round < ROUNDS; round++) begin
        scale_round[round] <= pass && stage[STAGE_SCALE+round-1];
      end
    end
  end

  cpr_dd_search_boxcar #(
      .SUM_BITS(SUM_BITS),
      .WIDTHS  (WIDTHS)
  ) u_boxcar (
      .clk        (clk),
      .sum_load   (pass && stage[STAGE_SUM]),
      .read_sum   (results.read_sum),
      .piece_load (pass && stage[STAGE_PIECES]),
      .history    (old_row.history),
      .depth      (state_q.depth),
      .boxcar_load(pass && stage[STAGE_BOXCAR]),
      .scale_round(scale_round),
      .scales     (event_scales),
      .sum        (sum),
      .best_figure(best_figure),
      .best_boxcar(best_boxcar),
      .best_code  (best_code)
  );

  // ---------------------------------------------------------------------------
  // Runs and records
  // ---------------------------------------------------------------------------
  logic        run_step;
  logic        open_next;
  logic        skipped_next;
  record_t     run_next;
  state_word_t state_next;

  assign run_step = stage[STAGE_RUN];

  cpr_dd_search_run #(
      .TRIAL_BITS (TRIAL_BITS),
      .BOXCAR_BITS(BOXCAR_BITS)
  ) u_run (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (run_step),
      .kind        (event_kind),
      .trial       (late_trial),
      .thresh      (event_thresh),
      .run_max     (event_run_max),
      .output_time (event_time),
      .epoch       (event_epoch),
      .incomplete  (event_incomplete),
      .clamped     (event_clamped[late_trial]),
      .figure      (best_figure),
      .boxcar      (best_boxcar),
      .width_code  (best_code),
      .open_in     (state_q.open),
      .skipped_in  (state_q.skipped),
      .run_in      (state_q.run),
      .open_out    (open_next),
      .skipped_out (skipped_next),
      .run_out     (run_next),
      .record_valid(records.valid),
      .record      (records.record)
  );

  // ---------------------------------------------------------------------------
  // State word write-back
  // ---------------------------------------------------------------------------
  // A pass shifts its sum into the history and deepens it up to HIST. A skip
  // or a restart keeps the sums but empties the depth, so no width reaches
  // back over the gap.
  always_comb begin
    state_next         = state_q;
    state_next.open    = open_next;
    state_next.skipped = skipped_next;
    state_next.run     = run_next;
    if (pass) begin
      state_next.history = $bits(state_next.history)'({state_q.history, state_sum_q});
      state_next.depth   = (state_q.depth == DEPTH_FULL) ? DEPTH_FULL : state_q.depth + 1'b1;
    end else begin
      state_next.depth = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (run_step) begin
      state_word_q <= word_t'(state_next);
    end
  end

endmodule
