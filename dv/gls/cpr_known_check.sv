// =============================================================================
// cpr_known_check.sv : control outputs known once reset is released
// =============================================================================

module cpr_known_check (
    input logic clk,
    input logic rst_n,
    input logic s0_axis_tready,
    input logic s1_axis_tready,
    input logic s2_axis_tready,
    input logic s3_axis_tready,
    input logic m0_axis_tvalid,
    input logic m1_axis_tvalid,
    input logic m2_axis_tvalid,
    input logic m3_axis_tvalid,
    input logic m0_axis_tlast,
    input logic m1_axis_tlast,
    input logic m2_axis_tlast,
    input logic m3_axis_tlast,
    input logic pready,
    input logic pslverr,
    input logic irq
);

  localparam int CONTROLS = 15;
  localparam int REPORT_LIMIT = 10;

  logic  [CONTROLS-1:0] controls;
  string                names          [CONTROLS];
  int                   cycles_checked;
  int                   failures;

  assign controls = {
    s0_axis_tready,
    s1_axis_tready,
    s2_axis_tready,
    s3_axis_tready,
    m0_axis_tvalid,
    m1_axis_tvalid,
    m2_axis_tvalid,
    m3_axis_tvalid,
    m0_axis_tlast,
    m1_axis_tlast,
    m2_axis_tlast,
    m3_axis_tlast,
    pready,
    pslverr,
    irq
  };

  initial begin
    names = '{
        "s0_axis_tready",
        "s1_axis_tready",
        "s2_axis_tready",
        "s3_axis_tready",
        "m0_axis_tvalid",
        "m1_axis_tvalid",
        "m2_axis_tvalid",
        "m3_axis_tvalid",
        "m0_axis_tlast",
        "m1_axis_tlast",
        "m2_axis_tlast",
        "m3_axis_tlast",
        "pready",
        "pslverr",
        "irq"
    };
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
    if (cycles_checked == 0) $error("cpr_known_check: reset was never released");
  end

endmodule
