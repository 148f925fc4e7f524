// =============================================================================
// tb_dd_top.sv : top-level testbench of the dedispersion engine
// =============================================================================

module tb_dd_top #(
    parameter int CHANNELS  = 256,
    parameter int BANKS     = 32,
    parameter int TRIALS    = 64,
    parameter int RING_BINS = 512,
    parameter int WIDTHS    = 6,
    parameter int KLIM_MAX  = 480
);

  import cpr_tb_pkg::*;
  import cpr_dd_tb_pkg::RECORD_BITS;
  import cpr_dd_tb_pkg::DUMP_READS;
  import cpr_dd_tb_pkg::DUMP_ADDR;

  localparam int RESET_CYCLES = 32;
  localparam int DRAIN_DEFAULT = 4_000;
  localparam int WATCHDOG_DEFAULT = 100_000;
  localparam int PACE_DEFAULT = 10_000;
  // Sweep of a full ring of outputs, which may follow the last packet
  localparam int SWEEP_LIMIT = RING_BINS * (CHANNELS / BANKS * TRIALS + 128);

  // ---------------------------------------------------------------------------
  // Clock, cycle count, plusargs
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int   cycle;
  int   drain_cycles;
  int   watchdog_cycles;

  initial begin
    string stim_file;
    string log_file;

    clk   = 1'b1;
    rst_n = 1'b0;
    cycle = -RESET_CYCLES - 1;
    if (!$value$plusargs("stim=%s", stim_file)) $fatal(1, "+stim=FILE is required");
    if (!$value$plusargs("log=%s", log_file)) log_file = "observed.log";
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = DRAIN_DEFAULT;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = WATCHDOG_DEFAULT;

    cpr_dd_tb_pkg::read_stimulus(stim_file);
    if (cpr_dd_tb_pkg::drain_setting > 0) drain_cycles = cpr_dd_tb_pkg::drain_setting;
    if (cpr_dd_tb_pkg::watchdog_setting > 0) watchdog_cycles = cpr_dd_tb_pkg::watchdog_setting;
    cpr_tb_pkg::log_fd = $fopen(log_file, "w");
    if (cpr_tb_pkg::log_fd == 0) $fatal(1, "log file '%s' cannot be opened", log_file);
  end

  // Time is counted in cycles, so the period is two units of any timescale
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Bus signals
  // ---------------------------------------------------------------------------
  logic                    s_tvalid;
  logic                    s_tready;
  beat_t                   source_tdata;
  beat_t                   s_tdata;
  logic  [           31:0] s_tkeep;
  logic                    s_tlast;
  logic                    m_tvalid;
  logic                    m_tready;
  logic  [RECORD_BITS-1:0] m_tdata;
  logic                    m_tlast;

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic  [           13:0] paddr;
  logic  [           31:0] pwdata;
  logic  [            3:0] pstrb;
  logic  [            2:0] pprot;
  logic                    pready;
  logic  [           31:0] prdata;
  logic                    pslverr;
  logic                    irq;

  // ---------------------------------------------------------------------------
  // Scheduler: pacing and reset change at the falling edge
  // ---------------------------------------------------------------------------
  logic                    reset_next;
  logic                    reset_begin_next;
  int                      reset_until;
  int                      next_ctrl;
  int                      pace_rate;
  int                      gap_percent;
  logic  [           31:0] gap_seed;
  logic                    gap_load;

  initial begin
    reset_next       = 1'b1;
    reset_begin_next = 1'b0;
    reset_until      = 0;
    next_ctrl        = 0;
    pace_rate        = PACE_DEFAULT;
    gap_percent      = 0;
    gap_seed         = '0;
    gap_load         = 1'b0;
  end

  /* verilator lint_off BLKSEQ */  // model state updates in order within one edge
  always @(negedge clk) begin
    ctrl_cmd_t ctrl;
    bit        low;

    cycle    <= cycle + 1;
    gap_load <= 1'b0;

    // Decisions below are for the edge after the coming one
    while (next_ctrl < ctrl_cmds.size() && ctrl_cmds[next_ctrl].start <= cycle + 2) begin
      ctrl = ctrl_cmds[next_ctrl];
      next_ctrl++;
      case (ctrl.kind)
        CTRL_PACE: pace_rate <= ctrl.rate;
        CTRL_GAPS: begin
          gap_percent <= ctrl.percent;
          gap_seed    <= ctrl.seed;
          gap_load    <= 1'b1;
        end
        CTRL_RESET: begin
          if (ctrl.start + ctrl.cycles > reset_until) reset_until = ctrl.start + ctrl.cycles;
          log_line($sformatf("reset %0d %0d", ctrl.start, ctrl.start + ctrl.cycles));
        end
        default:   ;
      endcase
    end

    low = (cycle + 2 < 0) || (cycle + 2 < reset_until);
    reset_begin_next <= low && !reset_next;
    reset_next       <= low;

    // Reset moves half a cycle before the edge that samples it
    rst_n            <= !reset_next;
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Bus models
  // ---------------------------------------------------------------------------
  logic source_handshake;
  logic source_pending;
  int   source_packets;
  logic sink_handshake;
  logic sink_busy;
  int   sink_records;
  logic apb_completed;
  logic apb_pending;

  cpr_axis_source #(
      .PORT       (0),
      .SINGLE_PORT(1)
  ) u_source (
      .clk             (clk),
      .cycle           (cycle),
      .reset_begin_next(reset_begin_next),
      .pace_rate       (pace_rate),
      .gap_percent     (gap_percent),
      .gap_seed        (gap_seed),
      .gap_load        (gap_load),
      .tvalid          (s_tvalid),
      .tready          (s_tready),
      .tdata           (source_tdata),
      .tkeep           (s_tkeep),
      .tlast           (s_tlast),
      .handshake       (source_handshake),
      .pending         (source_pending),
      .packets_sent    (source_packets)
  );

  cpr_dd_record_sink u_sink (
      .clk             (clk),
      .rst_n           (rst_n),
      .cycle           (cycle),
      .tvalid          (m_tvalid),
      .tready          (m_tready),
      .tdata           (m_tdata),
      .tlast           (m_tlast),
      .handshake       (sink_handshake),
      .busy            (sink_busy),
      .records_received(sink_records)
  );

  // The router's APB4 master, whose 14-bit address carries the engine's 12
  cpr_apb_master u_apb (
      .clk             (clk),
      .cycle           (cycle),
      .reset_begin_next(reset_begin_next),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .completed       (apb_completed),
      .pending         (apb_pending)
  );

  cpr_dd_port_check u_port_check (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycle   (cycle),
      .s_tready(s_tready),
      .m_tvalid(m_tvalid),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr[11:0]),
      .pready  (pready),
      .prdata  (prdata),
      .pslverr (pslverr),
      .irq     (irq)
  );

  // ---------------------------------------------------------------------------
  // Payload lanes of the engine's packets
  // ---------------------------------------------------------------------------
  // The shared source frames the packets and paces the beats. Its payload
  // lanes are replaced here at the falling edge, from the beat it presents.
  always @(negedge clk) begin
    if (u_source.tvalid === 1'b1 && u_source.beat > 0) begin
      s_tdata <= cpr_dd_tb_pkg::payload_beat(cpr_dd_tb_pkg::packets[u_source.cmd.index],
                                             u_source.beat - 1);
    end else begin
      s_tdata <= source_tdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  cpr_dd_top #(
      .CHANNELS (CHANNELS),
      .BANKS    (BANKS),
      .TRIALS   (TRIALS),
      .RING_BINS(RING_BINS),
      .WIDTHS   (WIDTHS),
      .KLIM_MAX (KLIM_MAX)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_tvalid),
      .s_axis_tready(s_tready),
      .s_axis_tdata (s_tdata),
      .s_axis_tkeep (s_tkeep),
      .s_axis_tlast (s_tlast),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_tready),
      .m_axis_tdata (m_tdata),
      .m_axis_tlast (m_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr[11:0]),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Interrupt log
  // ---------------------------------------------------------------------------
  logic irq_logged;

  initial irq_logged = 1'b0;

  always @(posedge clk) begin
    if ((irq === 1'b1) != irq_logged) begin
      log_line($sformatf("irq %0d %0d", cycle, (irq === 1'b1) ? 1 : 0));
      irq_logged <= (irq === 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog, drain, final dump and finish
  // ---------------------------------------------------------------------------
  int stall_count;
  int idle_count;
  int settle_count;
  bit dumping;
  int dump_reads;

  initial begin
    stall_count  = 0;
    idle_count   = 0;
    settle_count = 0;
    dumping      = 0;
    dump_reads   = 0;
  end

  function automatic void finish();
    log_line($sformatf("end %0d", cycle));
    $fclose(cpr_tb_pkg::log_fd);
    $display("tb_dd_top: %0d cycles, %0d packets in, %0d records out, %0d violations", cycle + 1,
             source_packets, sink_records, cpr_tb_pkg::violations);
    if (cpr_tb_pkg::violations != 0) $fatal(1, "tb_dd_top: %0d violations", cpr_tb_pkg::violations);
    $finish;
  endfunction

  // The registers are read once the run has drained
  function automatic void start_dump();
    apb_cmd_t apb;
    log_line($sformatf("dump %0d", cycle));
    for (int i = 0; i < DUMP_READS; i++) begin
      apb.start = cycle + 1;
      apb.write = 0;
      apb.addr  = {2'b00, DUMP_ADDR[i]};
      apb.data  = '0;
      apb.strb  = '0;
      apb_cmds.push_back(apb);
    end
    dumping = 1;
  endfunction

  // A violation ends the run at once, with the log closed
  always @(posedge clk) begin
    if (cpr_tb_pkg::violations != 0) finish();
  end

  /* verilator lint_off BLKSEQ */  // model state updates in order within one edge
  always @(posedge clk) begin
    bit progress;
    bit waiting;
    bit inputs_done;

    progress    = apb_completed || source_handshake || sink_handshake;
    waiting     = apb_pending || source_pending;
    inputs_done = !apb_pending && !source_pending;
    if (cycle > end_time) waiting = waiting || sink_busy;

    if (rst_n !== 1'b1 || !waiting || progress) begin
      stall_count = 0;
    end else begin
      stall_count++;
      if (stall_count >= watchdog_cycles) begin
        violation(cycle, $sformatf("watchdog: no transfer for %0d cycles", watchdog_cycles));
      end
    end

    if (dumping) begin
      if (apb_completed) dump_reads++;
      if (dump_reads == DUMP_READS) finish();
    end else if (cycle > end_time && inputs_done) begin
      idle_count = (sink_busy || sink_handshake || progress) ? 0 : idle_count + 1;
      settle_count++;
      if (idle_count >= drain_cycles) begin
        start_dump();
      end else if (settle_count >= drain_cycles + watchdog_cycles + SWEEP_LIMIT) begin
        violation(
            cycle, $sformatf(
            "drain: candidate port still busy %0d cycles after the inputs finished", settle_count));
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
