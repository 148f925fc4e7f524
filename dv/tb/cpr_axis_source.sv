// =============================================================================
// cpr_axis_source.sv : AXI4-Stream source modelling one MAC
// =============================================================================

module cpr_axis_source
  import cpr_tb_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic        clk,
    input int          cycle,
    input logic        reset_begin_next,
    input int          pace_rate,
    input int          gap_percent,
    input logic [31:0] gap_seed,
    input logic        gap_load,

    output logic         tvalid,
    input  logic         tready,
    output beat_t        tdata,
    output logic  [31:0] tkeep,
    output logic         tlast,

    output logic handshake,
    output logic pending,
    output int   packets_sent
);

  int          next_cmd;
  bit          active;
  packet_cmd_t cmd;
  beat_t       header;
  int          beat;
  int          total_beats;
  int          keep_beat;
  int          header_cycle;
  int          credit;
  logic [31:0] gap_state;

  initial begin
    next_cmd     = 0;
    active       = 0;
    beat         = 0;
    total_beats  = 0;
    keep_beat    = -1;
    header_cycle = -1;
    credit       = 0;
    gap_state    = 32'h1;
    packets_sent = 0;
    tvalid       = 1'b0;
    tdata        = '0;
    tkeep        = '1;
    tlast        = 1'b0;
    handshake    = 1'b0;
    pending      = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Packet shape from the run size and the injected error
  // ---------------------------------------------------------------------------
  function automatic void load(int payload);
    total_beats = 1 + payload;
    keep_beat   = -1;
    case (cmd.err)
      ERR_TRUNCATE: begin
        if (cmd.err_arg >= payload) begin
          $fatal(1, "pkt %0d: truncate:%0d needs a payload of more than %0d beats", cmd.index,
                 cmd.err_arg, cmd.err_arg);
        end
        total_beats = 1 + cmd.err_arg;
      end
      ERR_OVERSIZE: total_beats = 1 + payload + cmd.err_arg;
      ERR_KEEP: begin
        if (cmd.err_arg >= payload) begin
          $fatal(1, "pkt %0d: keep:%0d is past the payload of %0d beats", cmd.index, cmd.err_arg,
                 payload);
        end
        keep_beat = 1 + cmd.err_arg;
      end
      default: ;
    endcase
  endfunction

  function automatic void drive_beat();
    logic [31:0] keep;
    keep = '1;
    if (beat == keep_beat) keep[0] = 1'b0;
    if (beat == 0 && cmd.header_keep >= 0) keep[cmd.header_keep] = 1'b0;
    tvalid <= 1'b1;
    tdata  <= (beat == 0) ? header : payload_beat(cmd.seed, beat - 1);
    tkeep  <= keep;
    tlast  <= (beat == total_beats - 1);
  endfunction

  // Bus contents of a gap are noise, which the block must ignore
  function automatic void drive_gap();
    tvalid <= 1'b0;
    tdata  <= payload_beat(gap_state, 0);
    tkeep  <= gap_state;
    tlast  <= gap_state[7];
  endfunction

  // ---------------------------------------------------------------------------
  // One edge: take the handshake, then drive the next cycle
  // ---------------------------------------------------------------------------
  /* verilator lint_off BLKSEQ */  // model state updates in order within one edge
  always @(posedge clk) begin
    bit moved;
    bit queued;
    bit start_next;
    bit gap;

    moved  = tvalid && tready;
    credit = (pace_rate == 0) ? 0 : credit + pace_rate;

    if (gap_load) gap_state = random_seed(gap_seed);
    gap = 0;
    if (gap_percent != 0) begin
      gap_state = next_random(gap_state);
      gap = (gap_state % 100) < 32'(gap_percent);
    end

    if (moved) begin
      if (pace_rate != 0) credit = credit - PACE_BEAT_COST;
      if (beat == 0) header_cycle = cycle;
      if (beat == total_beats - 1) begin
        log_line($sformatf("in %0d %0d %0d %0d", PORT, cmd.index, header_cycle, cycle));
        packets_sent <= packets_sent + 1;
        active = 0;
      end else begin
        beat++;
      end
    end

    // Reset drops the packet on the wire and every queued packet
    if (reset_begin_next) begin
      if (active && (beat > 0)) begin
        log_line($sformatf("in %0d %0d %0d -1", PORT, cmd.index, header_cycle));
      end
      active = 0;
      while (next_cmd < packet_cmds[PORT].size() && packet_cmds[PORT][next_cmd].start <= cycle) begin
        next_cmd++;
      end
      credit = 0;
    end

    // The line keeps filling the MAC FIFO while packets wait, so credit
    // builds up only while one is queued
    queued = next_cmd < packet_cmds[PORT].size() && packet_cmds[PORT][next_cmd].start <= cycle + 1;
    if (!active && !queued && credit > 0) credit = 0;

    start_next = !active && queued && credit >= 0;
    if (start_next) begin
      cmd = packet_cmds[PORT][next_cmd];
      next_cmd++;
      header = input_header(cmd);
      load(payload_beats(cmd.size));
      beat   = 0;
      active = 1;
    end

    // A beat after the header may be held back for a gap, once the last
    // beat has been taken or while a gap runs
    if (active) begin
      if (start_next) drive_beat();
      else if (moved || tvalid !== 1'b1) begin
        if (gap) drive_gap();
        else drive_beat();
      end
    end else begin
      tvalid <= 1'b0;
      tlast  <= 1'b0;
    end

    handshake <= moved;
    pending   <= active || queued;
  end
  /* verilator lint_on BLKSEQ */

endmodule
