// =============================================================================
// cpr_dd_search_run.sv : per-trial run state and candidate records
// =============================================================================

module cpr_dd_search_run
  import cpr_dd_pkg::*;
#(
    parameter int TRIAL_BITS  = 6,
    parameter int BOXCAR_BITS = 29
) (
    input logic clk,
    input logic rst_n,

    input logic                          step,
    input result_kind_e                  kind,
    input logic         [TRIAL_BITS-1:0] trial,
    input figure_t                       thresh,
    input run_length_t                   run_max,

    input seq_t                          output_time,
    input epoch_t                        epoch,
    input logic                          incomplete,
    input logic                          clamped,
    input figure_t                       figure,
    input logic signed [BOXCAR_BITS-1:0] boxcar,
    input width_code_t                   width_code,

    input  logic    open_in,
    input  logic    skipped_in,
    input  record_t run_in,
    output logic    open_out,
    output logic    skipped_out,
    output record_t run_out,

    output logic    record_valid,
    output record_t record
);

  localparam int BOXCAR_FIELD_BITS = 32;

  // ---------------------------------------------------------------------------
  // Candidate of this output
  // ---------------------------------------------------------------------------
  record_t candidate;

  always_comb begin
    candidate                       = '0;
    candidate.output_time           = output_time;
    candidate.figure                = figure;
    candidate.boxcar                = BOXCAR_FIELD_BITS'(boxcar);
    candidate.epoch                 = epoch;
    candidate.width_code            = width_code;
    candidate.flags.flag_clamped    = clamped;
    candidate.flags.flag_incomplete = incomplete;
  end

  // ---------------------------------------------------------------------------
  // Run update
  // ---------------------------------------------------------------------------
  // A run ends at the first hit whose length reaches or passes RUN_MAX, so a
  // lowered RUN_MAX ends a longer run at its next hit and no length wraps.
  logic    hit;
  logic    take_peak;
  logic    made;
  record_t grown;
  record_t made_record;

  assign hit       = figure >= thresh;
  assign take_peak = !open_in || figure > run_in.figure;

  always_comb begin
    grown            = take_peak ? candidate : run_in;
    grown.run_length = open_in ? run_in.run_length + 1'b1 : run_length_t'(1);
  end

  always_comb begin
    open_out    = open_in;
    skipped_out = skipped_in;
    run_out     = run_in;
    made        = 1'b0;
    made_record = run_in;

    case (kind)
      RESULT_PASS: begin
        if (hit) begin
          run_out = grown;
          if (grown.run_length >= run_max) begin
            made                           = 1'b1;
            made_record                    = grown;
            made_record.flags.flag_run_max = 1'b1;
            made_record.flags.flag_skipped = skipped_in;
            open_out                       = 1'b0;
          end else begin
            open_out = 1'b1;
          end
        end else if (open_in) begin
          made                           = 1'b1;
          made_record.flags.flag_skipped = skipped_in;
          open_out                       = 1'b0;
        end
      end
      RESULT_SKIP: begin
        if (open_in) begin
          made                            = 1'b1;
          made_record.flags.flag_skipped  = 1'b1;
          made_record.flags.flag_cut_skip = 1'b1;
          open_out                        = 1'b0;
        end else begin
          skipped_out = 1'b1;
        end
      end
      default: begin
        if (open_in) begin
          made                              = 1'b1;
          made_record.flags.flag_skipped    = skipped_in;
          made_record.flags.flag_cut_rebase = 1'b1;
          open_out                          = 1'b0;
        end
        skipped_out = 1'b0;
      end
    endcase

    if (made) begin
      skipped_out = 1'b0;
    end
    made_record.trial = 6'(trial);
  end

  // ---------------------------------------------------------------------------
  // Record register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else begin
      record_valid <= step && made;
    end
  end

  always_ff @(posedge clk) begin
    if (step && made) begin
      record <= made_record;
    end
  end

endmodule
