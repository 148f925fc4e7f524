// =============================================================================
// cpr_apb_check.sv : APB4 protocol assertions at the control port
// =============================================================================

module cpr_apb_check (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [13:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,
    input logic        irq
);

  // Registers answer at once, table entries and commands may wait
  function automatic bit register_address(logic [13:0] addr);
    return addr inside {14'h000, 14'h004, 14'h008, 14'h00C, 14'h010, 14'h014, 14'h018, 14'h01C,
                        14'h020, 14'h024, 14'h028, 14'h030, 14'h040, 14'h044, 14'h048, 14'h050,
                        14'h054, 14'h058} ||
           (addr >= 14'h080 && addr <= 14'h0AC && addr[1:0] == 2'b00);
  endfunction

  logic access;

  assign access = psel && penable;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_pready :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_reset_irq :
  assert property (@(posedge clk) !rst_n |-> !irq);

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq));

  // ---------------------------------------------------------------------------
  // Master side
  // ---------------------------------------------------------------------------
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_access_hold :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ));

  a_read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == '0);

  // ---------------------------------------------------------------------------
  // Slave side
  // ---------------------------------------------------------------------------
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> !$isunknown(pready));

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )));

  a_register_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access && register_address(
      paddr
  ) |-> pready);

endmodule
