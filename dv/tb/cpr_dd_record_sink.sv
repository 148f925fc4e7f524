// =============================================================================
// cpr_dd_record_sink.sv : candidate record sink, pacing and stream checks
// =============================================================================

module cpr_dd_record_sink
  import cpr_tb_pkg::*;
  import cpr_dd_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input int   cycle,

    input  logic                   tvalid,
    output logic                   tready,
    input  logic [RECORD_BITS-1:0] tdata,
    input  logic                   tlast,

    output logic handshake,
    output logic busy,
    output int   records_received
);

  int                               next_cmd;
  candidate_cmd_t                   cmd;
  logic           [           31:0] random_state;
  int                               pattern_phase;
  int                               spell_left;
  logic                             ready_final;
  logic                             middle_reset;
  logic                             middle_valid;
  logic           [RECORD_BITS-1:0] middle_data;
  logic                             middle_last;
  bit                               stalled;
  logic           [RECORD_BITS-1:0] stalled_data;

  initial begin
    next_cmd = 0;
    cmd = '{
        start: 0,
        mode: CANDIDATE_ON,
        percent: 100,
        length: 1,
        seed: 0,
        pattern: '0,
        pattern_length: 0
    };
    random_state = 32'h1;
    pattern_phase = 0;
    spell_left = 0;
    ready_final = 1'b0;
    middle_reset = 1'b0;
    middle_valid = 1'b0;
    middle_data = '0;
    middle_last = 1'b0;
    stalled = 0;
    stalled_data = '0;
    records_received = 0;
    tready = 1'b0;
    handshake = 1'b0;
    busy = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // One edge: checks, record capture, next tready
  // ---------------------------------------------------------------------------
  /* verilator lint_off BLKSEQ */  // model state updates in order within one edge
  always @(posedge clk) begin
    bit moved;

    // The reset level of tvalid is checked with the other outputs
    moved = 0;
    if (rst_n !== 1'b1) begin
      stalled = 0;
    end else begin

      // tready was the opposite of its final value in the first half of the
      // cycle, so any change here is a path from tready to the outputs
      if (middle_reset === 1'b1 && tvalid !== middle_valid) begin
        violation(cycle, "m_axis: tvalid follows tready within the cycle");
      end else if (middle_reset === 1'b1 && (tdata !== middle_data || tlast !== middle_last)) begin
        violation(cycle, "m_axis: record follows tready within the cycle");
      end

      if (tvalid !== 1'b0 && tvalid !== 1'b1) begin
        violation(cycle, "m_axis: tvalid unknown");
      end else if (stalled && tvalid !== 1'b1) begin
        violation(cycle, "m_axis: tvalid dropped while stalled");
      end else if (stalled && tdata !== stalled_data) begin
        violation(cycle, "m_axis: record changed while stalled");
      end

      if (tvalid === 1'b1) begin
        if ($isunknown(tdata)) violation(cycle, "m_axis: record unknown");
        if (tlast !== 1'b1) violation(cycle, "m_axis: tlast not high with tvalid");
      end

      moved = (tvalid === 1'b1) && (tready === 1'b1);
      if (moved) begin
        log_line($sformatf("rec %0d %032h", cycle, tdata));
        records_received <= records_received + 1;
      end

      stalled      = (tvalid === 1'b1) && (tready !== 1'b1);
      stalled_data = tdata;
    end

    // Next tready, driven inverted until the falling edge
    while (next_cmd < candidate_cmds.size() && candidate_cmds[next_cmd].start <= cycle + 1) begin
      cmd           = candidate_cmds[next_cmd];
      random_state  = random_seed(cmd.seed);
      pattern_phase = 0;
      spell_left    = 0;
      next_cmd++;
    end
    case (cmd.mode)
      CANDIDATE_OFF: ready_final = 1'b0;
      CANDIDATE_RANDOM: begin
        random_state = next_random(random_state);
        ready_final  = (random_state % 100) < 32'(cmd.percent);
      end
      CANDIDATE_PATTERN: begin
        ready_final   = cmd.pattern[pattern_phase];
        pattern_phase = (pattern_phase + 1 < cmd.pattern_length) ? pattern_phase + 1 : 0;
      end
      CANDIDATE_SPELLS: begin
        if (spell_left > 0) begin
          spell_left--;
        end else begin
          random_state = next_random(random_state);
          if ((random_state % 1000) < 32'(cmd.percent)) begin
            spell_left = 1 + int'((random_state >> 10) % 32'(cmd.length));
          end
        end
        ready_final = (spell_left == 0);
      end
      default: ready_final = 1'b1;
    endcase
    tready    <= !ready_final;

    handshake <= moved;
    busy      <= (tvalid === 1'b1);
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Falling edge: outputs under the inverted tready, then the final tready
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    middle_reset <= rst_n;
    middle_valid <= tvalid;
    middle_data  <= tdata;
    middle_last  <= tlast;
    tready       <= ready_final;
  end

endmodule
