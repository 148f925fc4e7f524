// =============================================================================
// cpr_fdw_phase_formal.sv : short tag-carrying phase unit for the proofs
// =============================================================================

// Stands in for cpr_fdw_phase in the engine proofs only. The model reads and
// the packet release are the assignments of the real unit. The gain of each
// entry is taken at the same stage as there and sent on one cycle later, so
// the weight path is 4 cycles long instead of 13, and no delay or phase is
// formed.
module cpr_fdw_phase
  import cpr_fdw_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  config_t                cfg,
           cpr_fdw_beat_if.sink    beat,
           cpr_fdw_model_if.phase  model,
           cpr_fdw_phase_if.source phase,
    output logic                   range_error
);

  localparam int PHASE_LATENCY = 3;

  config_t unused_cfg;
  assign unused_cfg = cfg;

  // ---------------------------------------------------------------------------
  // Model reads and packet release
  // ---------------------------------------------------------------------------
  assign model.read_valid   = beat.valid && beat.new_antenna;
  assign model.read_copy    = beat.copy;
  assign model.read_antenna = beat.antenna;
  assign model.done         = beat.valid && beat.last;
  assign model.done_copy    = beat.copy;

  // ---------------------------------------------------------------------------
  // Gain of the entry, held over the beats of its antenna
  // ---------------------------------------------------------------------------
  logic [PHASE_LATENCY:1] valid_q;
  logic [            2:1] new_antenna_q;
  gain_t                  gain_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q       <= '0;
      new_antenna_q <= '0;
    end else begin
      valid_q       <= {valid_q[PHASE_LATENCY-1:1], beat.valid};
      new_antenna_q <= {new_antenna_q[1], beat.valid && beat.new_antenna};
    end
  end

  always_ff @(posedge clk) begin
    if (new_antenna_q[2]) begin
      gain_q <= model.entry.gain;
    end
  end

  assign phase.valid = valid_q[PHASE_LATENCY];
  assign phase.phase = '0;
  assign phase.gain  = gain_q;
  assign range_error = 1'b0;

endmodule
