// =============================================================================
// cpr_fdw_port_check.sv : engine reset, input ready and APB4 checks
// =============================================================================

module cpr_fdw_port_check
  import cpr_tb_pkg::violation;
  import cpr_fdw_tb_pkg::ADDR_COMMAND;
  import cpr_fdw_tb_pkg::ADDR_TABLE_OP;
(
    input logic        clk,
    input logic        rst_n,
    input int          cycle,
    input logic        s_tready,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,
    input logic        irq
);

  logic middle_reset;
  logic middle_ready;
  bit   access_waited;

  initial begin
    middle_reset  = 1'b0;
    middle_ready  = 1'b0;
    access_waited = 0;
  end

  // Commands and table operations may wait, every other access completes at once
  function automatic bit may_wait(logic write, logic [11:0] addr);
    return write && ({addr[11:2], 2'b00} == ADDR_COMMAND || {addr[11:2], 2'b00} == ADDR_TABLE_OP);
  endfunction

  // The sink drives m_axis_tready inverted up to the falling edge
  always @(negedge clk) begin
    middle_reset <= rst_n;
    middle_ready <= s_tready;
  end

  // Outputs are gated by rst_n, so they are checked from the first edge of a reset
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      if (s_tready !== 1'b0) violation(cycle, "s_axis_tready not low in reset");
      if (pready !== 1'b0) violation(cycle, "pready not low in reset");
      if (irq !== 1'b0) violation(cycle, "irq not low in reset");
      access_waited <= 0;
    end else begin

      // Input ready and interrupt
      if (s_tready !== 1'b0 && s_tready !== 1'b1) begin
        violation(cycle, "s_axis_tready unknown");
      end else if (middle_reset === 1'b1 && s_tready !== middle_ready) begin
        violation(cycle, "s_axis_tready follows m_axis_tready within the cycle");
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
          access_waited <= 0;
        end else begin
          if (!access_waited && !may_wait(pwrite, paddr)) begin
            violation(cycle, $sformatf(
                      "wait state on a register %s of %03h", pwrite ? "write" : "read", paddr));
          end
          access_waited <= 1;
        end
      end
    end
  end

endmodule
