// =============================================================================
// cpr_axis_source.sv : AXI4-Stream source modelling one MAC
// =============================================================================

module cpr_axis_source
  import cpr_tb_pkg::*;
#(
    parameter int PORT        = 0,
    // Engine input: no port in the log, wait runs logged
    parameter bit SINGLE_PORT = 0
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

  int                 next_cmd;
  bit                 active;
  source_cmd_t        cmd;
  int                 beat;
  int                 total_beats;
  int                 header_cycle;
  int                 credit;
  logic        [31:0] gap_state;
  int                 pause_left;
  string              wait_kind;
  int                 wait_beats;
  int                 wait_first;
  int                 wait_last;

  initial begin
    next_cmd     = 0;
    active       = 0;
    beat         = 0;
    total_beats  = 0;
    header_cycle = -1;
    credit       = 0;
    gap_state    = 32'h1;
    pause_left   = 0;
    wait_kind    = "";
    wait_beats   = 0;
    wait_first   = 0;
    wait_last    = 0;
    packets_sent = 0;
    tvalid       = 1'b0;
    tdata        = '0;
    tkeep        = '1;
    tlast        = 1'b0;
    handshake    = 1'b0;
    pending      = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Beats of the current packet
  // ---------------------------------------------------------------------------
  function automatic void drive_beat();
    logic [31:0] keep;
    keep = '1;
    if (beat == 0 && cmd.header_keep >= 0) keep[cmd.header_keep] = 1'b0;
    if (beat == cmd.keep_beat) keep = keep & ~cmd.keep_mask;
    tvalid <= 1'b1;
    tdata  <= (beat == 0) ? cmd.header : source_beat(cmd, beat - 1);
    tkeep  <= keep;
    tlast  <= (beat == total_beats - 1);
  endfunction

  // Bus contents of a gap are noise, which the engine must ignore
  function automatic void drive_gap();
    tvalid <= 1'b0;
    tdata  <= payload_beat(gap_state, 0);
    tkeep  <= gap_state;
    tlast  <= gap_state[7];
  endfunction

  // ---------------------------------------------------------------------------
  // Cycles of an open packet without a beat taken, logged as runs
  // ---------------------------------------------------------------------------
  // Kind w is tvalid low with tready high, g both low, h tvalid high with
  // tready low
  function automatic void flush_wait();
    if (SINGLE_PORT && wait_kind != "") begin
      log_line($sformatf(
               "wait %0d %0d %0d %0d %s", cmd.index, wait_beats, wait_first, wait_last, wait_kind));
    end
    wait_kind = "";
  endfunction

  function automatic void note_wait(string kind);
    if (wait_kind != kind || wait_beats != beat || wait_last != cycle - 1) begin
      flush_wait();
      wait_kind  = kind;
      wait_beats = beat;
      wait_first = cycle;
    end
    wait_last = cycle;
  endfunction

  function automatic void log_in(int last_cycle);
    if (SINGLE_PORT) log_line($sformatf("in %0d %0d %0d", cmd.index, header_cycle, last_cycle));
    else log_line($sformatf("in %0d %0d %0d %0d", PORT, cmd.index, header_cycle, last_cycle));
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

    moved  = (tvalid === 1'b1) && (tready === 1'b1);
    credit = (pace_rate == 0) ? 0 : credit + pace_rate;

    if (gap_load) gap_state = random_seed(gap_seed);
    gap = 0;
    if (gap_percent != 0) begin
      gap_state = next_random(gap_state);
      gap = (gap_state % 100) < 32'(gap_percent);
    end

    if (active && beat > 0 && !moved) begin
      if (tvalid !== 1'b1) note_wait((tready === 1'b1) ? "w" : "g");
      else note_wait("h");
    end

    if (moved) begin
      if (pace_rate != 0) credit = credit - PACE_BEAT_COST;
      if (beat == 0) header_cycle = cycle;
      if (beat == total_beats - 1) begin
        flush_wait();
        log_in(cycle);
        packets_sent <= packets_sent + 1;
        active = 0;
      end else begin
        beat++;
        if (beat == cmd.pause_beat + 1) pause_left = cmd.pause_cycles;
      end
    end

    // Reset drops the packet on the wire and every queued packet
    if (reset_begin_next) begin
      if (active && beat > 0) begin
        flush_wait();
        log_in(-1);
      end
      active     = 0;
      pause_left = 0;
      while (next_cmd < source_cmds[PORT].size() &&
             source_cmds[PORT][next_cmd].start <= cycle) begin
        next_cmd++;
      end
      credit = 0;
    end

    // The line keeps filling the MAC FIFO while packets wait, so credit
    // builds up only while one is queued
    queued = next_cmd < source_cmds[PORT].size() && source_cmds[PORT][next_cmd].start <= cycle + 1;
    if (!active && !queued && credit > 0) credit = 0;

    start_next = !active && queued && credit >= 0;
    if (start_next) begin
      cmd = source_cmds[PORT][next_cmd];
      next_cmd++;
      total_beats = cmd.total_beats;
      beat        = 0;
      active      = 1;
    end

    // A beat after the header may be held back for a gap, once the beat
    // before it has been taken or while a gap runs. A pause holds it back
    // for a fixed number of cycles.
    if (active) begin
      if (start_next) drive_beat();
      else if (moved || tvalid !== 1'b1) begin
        if (pause_left > 0) begin
          pause_left--;
          drive_gap();
        end else if (gap) drive_gap();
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
