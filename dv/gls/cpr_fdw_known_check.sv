// =============================================================================
// cpr_fdw_known_check.sv : engine control outputs known out of reset
// =============================================================================

module cpr_fdw_known_check (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tready,
    input logic m_axis_tvalid,
    input logic m_axis_tlast,
    input logic pready,
    input logic pslverr,
    input logic irq
);

  localparam int CONTROLS = 6;
  localparam int REPORT_LIMIT = 10;

  logic  [CONTROLS-1:0] controls;
  string                names          [CONTROLS];
  int                   unknown_cycles [CONTROLS];
  int                   cycles_checked;
  int                   failures;

  assign controls = {s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq};

  initial begin
    names = '{"s_axis_tready", "m_axis_tvalid", "m_axis_tlast", "pready", "pslverr", "irq"};
    unknown_cycles = '{default: 0};
    cycles_checked = 0;
    failures = 0;
  end

  // Every edge with reset released
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      cycles_checked++;
      for (int index = 0; index < CONTROLS; index++) begin
        if ($isunknown(controls[CONTROLS-1-index])) begin
          failures++;
          unknown_cycles[index]++;
          if (failures <= REPORT_LIMIT) begin
            $error("cpr_known_check: %s is %b in cycle %0d out of reset", names[index],
                   controls[CONTROLS-1-index], cycles_checked);
          end
        end
      end
    end
  end

  // A run that never leaves reset has shown nothing
  final begin
    $display("cpr_known_check: %0d cycles out of reset checked, %0d unknown values",
             cycles_checked, failures);
    for (int index = 0; index < CONTROLS; index++) begin
      if (unknown_cycles[index] != 0) begin
        $display("cpr_known_check: %s unknown in %0d cycles", names[index], unknown_cycles[index]);
      end
    end
    if (cycles_checked == 0) $error("cpr_known_check: reset was never released");
  end

endmodule
