// =============================================================================
// cpr_dd_report.sv : candidate FIFO and AXI4-Stream master
// =============================================================================

module cpr_dd_report
  import cpr_dd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    cpr_dd_record_if.report records,

    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [RECORD_BITS-1:0] m_axis_tdata,
    output logic                   m_axis_tlast,

    output events_t events
);

  localparam int COUNT_BITS = $clog2(RECORD_DEPTH + 1);

  typedef logic [COUNT_BITS-1:0] count_t;

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  logic                     full;
  logic                     push;
  logic                     pop;
  logic                     queue_valid;
  logic   [RECORD_BITS-1:0] queue_data;
  count_t                   queue_count;

  assign full = queue_count == count_t'(RECORD_DEPTH);
  assign push = records.valid && !full;

  cpr_fifo #(
      .WIDTH(RECORD_BITS),
      .DEPTH(RECORD_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(records.record),
      .pop      (pop),
      .pop_valid(queue_valid),
      .pop_data (queue_data),
      .count    (queue_count)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  // tvalid comes from its own register, which follows the queue's occupancy,
  // so it never passes through the count compare or depends on tready.
  logic out_valid;

  assign pop = out_valid && m_axis_tready;

  // out_valid equals the queue's own valid, which only the checker reads
  logic unused_queue_valid;
  assign unused_queue_valid = queue_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= queue_count + count_t'(push) - count_t'(pop) != '0;
    end
  end

  assign m_axis_tvalid = rst_n && out_valid;
  assign m_axis_tdata  = queue_data;
  assign m_axis_tlast  = rst_n && out_valid;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_comb begin
    events             = '0;
    events.record      = push;
    events.record_drop = records.valid && full;
  end

endmodule
