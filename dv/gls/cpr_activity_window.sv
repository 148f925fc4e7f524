// =============================================================================
// cpr_activity_window.sv : end of an activity window and its traffic
// =============================================================================

module cpr_activity_window #(
    parameter int PORTS = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PORTS-1:0] input_beats,
    input logic [PORTS-1:0] output_beats
);

  int start_cycle;
  int window_cycles;
  int cycle;
  int input_count;
  int output_count;
  bit running;

  initial begin
    if (!$value$plusargs("activity_start=%d", start_cycle)) start_cycle = -1;
    if (!$value$plusargs("activity_cycles=%d", window_cycles)) window_cycles = 0;
    running      = 1'b0;
    cycle        = 0;
    input_count  = 0;
    output_count = 0;
  end

  // Cycles are counted from the first edge with reset released
  always @(posedge clk) begin
    if (start_cycle >= 0 && (running || rst_n === 1'b1)) begin
      if (cycle >= start_cycle) begin
        input_count += $countones(input_beats);
        output_count += $countones(output_beats);
      end
      running = 1'b1;
      cycle++;
      if (cycle == start_cycle + window_cycles) begin
        $display("cpr_activity_window: cycles %0d to %0d, %0d input beats, %0d output beats",
                 start_cycle, cycle - 1, input_count, output_count);
        $finish;
      end
    end
  end

endmodule
