// =============================================================================
// cpr_dd_port_check.sv : engine reset, input ready and APB4 checks
// =============================================================================

module cpr_dd_port_check
  import cpr_tb_pkg::violation;
  import cpr_dd_tb_pkg::ADDR_COMMAND;
  import cpr_dd_tb_pkg::ADDR_TABLE_OP;
#(
    // Longest wait of one access: the table clear after reset and one operation
    parameter int WAIT_LIMIT = 2048
) (
    input logic        clk,
    input logic        rst_n,
    input int          cycle,
    input logic        s_tready,
    input logic        m_tvalid,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,
    input logic        irq
);

  logic previous_reset;
  int   wait_cycles;

  initial begin
    previous_reset = 1'b0;
    wait_cycles    = 0;
  end

  // Commands and table operations may wait, every other access completes at once
  function automatic bit may_wait(logic write, logic [11:0] addr);
    return write && ({addr[11:2], 2'b00} == ADDR_COMMAND || {addr[11:2], 2'b00} == ADDR_TABLE_OP);
  endfunction

  // Outputs are gated by rst_n, so they are checked from the first edge of a reset
  always @(posedge clk) begin
    previous_reset <= rst_n;
    if (rst_n !== 1'b1) begin
      if (s_tready !== 1'b0) violation(cycle, "s_axis_tready not low in reset");
      if (m_tvalid !== 1'b0) violation(cycle, "m_axis_tvalid not low in reset");
      if (pready !== 1'b0) violation(cycle, "pready not low in reset");
      if (irq !== 1'b0) violation(cycle, "irq not low in reset");
      wait_cycles <= 0;
    end else begin

      // Input ready from the second edge out of reset on
      if (previous_reset === 1'b1 && s_tready !== 1'b1) begin
        violation(cycle, "s_axis_tready not high out of reset");
      end else if (s_tready !== 1'b0 && s_tready !== 1'b1) begin
        violation(cycle, "s_axis_tready unknown");
      end
      if (irq !== 1'b0 && irq !== 1'b1) violation(cycle, "irq unknown");

      // APB4 slave
      if (psel === 1'b1 && penable === 1'b1) begin
        if (pready !== 1'b0 && pready !== 1'b1) begin
          violation(cycle, "pready unknown in the access phase");
        end else if (pready === 1'b1) begin
          if (pslverr !== 1'b0 && pslverr !== 1'b1) violation(cycle, "pslverr unknown");
          if (!pwrite && $isunknown(prdata)) begin
            violation(cycle, $sformatf("prdata unknown from %03h", paddr));
          end
          wait_cycles <= 0;
        end else begin
          if (wait_cycles == 0 && !may_wait(pwrite, paddr)) begin
            violation(cycle, $sformatf(
                      "wait state on a register %s of %03h", pwrite ? "write" : "read", paddr));
          end
          if (wait_cycles == WAIT_LIMIT) begin
            violation(cycle, $sformatf("access to %03h waited %0d cycles", paddr, WAIT_LIMIT));
          end
          wait_cycles <= wait_cycles + 1;
        end
      end
    end
  end

endmodule
