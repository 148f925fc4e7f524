// =============================================================================
// cpr_apb_master.sv : APB4 master running the stimulus transfers
// =============================================================================

module cpr_apb_master
  import cpr_tb_pkg::*;
(
    input logic clk,
    input int   cycle,
    input logic reset_begin_next,

    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [13:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr,

    output logic completed,
    output logic pending
);

  typedef enum int {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS
  } phase_e;

  phase_e          phase;
  int              next_cmd;
  apb_cmd_t        cmd;
  logic     [31:0] noise;

  initial begin
    phase     = PHASE_IDLE;
    next_cmd  = 0;
    noise     = 32'h1;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    pstrb     = '0;
    pprot     = '0;
    completed = 1'b0;
    pending   = 1'b0;
  end

  /* verilator lint_off BLKSEQ */  // model state updates in order within one edge
  always @(posedge clk) begin
    bit done;
    bit ready_now;

    done      = 0;
    ready_now = (pready === 1'b1);

    // Completion
    if (phase == PHASE_ACCESS && ready_now) begin
      done = 1;
      log_line($sformatf(
               "apb %0d %s %04h %08h %0d",
               cycle,
               cmd.write ? "W" : "R",
               cmd.addr,
               cmd.write ? cmd.data : prdata,
               (pslverr === 1'b1) ? 1 : 0
               ));
      phase = PHASE_IDLE;
    end else if (phase == PHASE_SETUP) begin
      phase = PHASE_ACCESS;
    end

    // Reset drops the transfer on the bus and every queued one
    if (reset_begin_next) begin
      phase = PHASE_IDLE;
      while (next_cmd < apb_cmds.size() && apb_cmds[next_cmd].start <= cycle) next_cmd++;
    end

    if (phase == PHASE_IDLE && next_cmd < apb_cmds.size() && apb_cmds[next_cmd].start <= cycle + 1) begin
      cmd = apb_cmds[next_cmd];
      next_cmd++;
      phase = PHASE_SETUP;
      noise = next_random(noise);
      paddr  <= cmd.addr;
      pwrite <= cmd.write;
      pwdata <= cmd.write ? cmd.data : noise;
      pstrb  <= cmd.strb;
      pprot  <= noise[2:0];
    end

    psel <= (phase != PHASE_IDLE);
    penable <= (phase == PHASE_ACCESS);
    completed <= done;
    pending   <= (phase != PHASE_IDLE) ||
                 (next_cmd < apb_cmds.size() && apb_cmds[next_cmd].start <= cycle + 1);
  end
  /* verilator lint_on BLKSEQ */

endmodule
