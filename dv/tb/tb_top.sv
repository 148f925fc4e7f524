// =============================================================================
// tb_top.sv : top-level testbench of the router
// =============================================================================

module tb_top;

  import cpr_tb_pkg::*;
  import cpr_tb_stim_pkg::*;

  localparam int RESET_CYCLES = 32;
  localparam int DRAIN_DEFAULT = 20_000;
  localparam int WATCHDOG_DEFAULT = 100_000;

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

    crc_init();
    read_stimulus(stim_file);
    log_fd = $fopen(log_file, "w");
    if (log_fd == 0) $fatal(1, "log file '%s' cannot be opened", log_file);
  end

  // Time is counted in cycles, so the period is two units of any timescale
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Bus signals
  // ---------------------------------------------------------------------------
  logic               s_tvalid         [PORTS];
  logic               s_tready         [PORTS];
  beat_t              s_tdata          [PORTS];
  logic        [31:0] s_tkeep          [PORTS];
  logic               s_tlast          [PORTS];
  logic               m_tvalid         [PORTS];
  logic               m_tready         [PORTS];
  beat_t              m_tdata          [PORTS];
  logic        [31:0] m_tkeep          [PORTS];
  logic               m_tlast          [PORTS];

  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [13:0] paddr;
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic               pready;
  logic        [31:0] prdata;
  logic               pslverr;
  logic               irq;

  // ---------------------------------------------------------------------------
  // Scheduler: controls and reset change at the falling edge
  // ---------------------------------------------------------------------------
  logic                           reset_next;
  logic                           reset_begin_next;
  int                             reset_until;
  int                             next_ctrl;
  int                             pace_rate        [PORTS];
  int                             gap_percent      [PORTS];
  logic                    [31:0] gap_seed         [PORTS];
  logic                           gap_load         [PORTS];
  ready_mode_e                    ready_mode       [PORTS];
  int                             ready_percent    [PORTS];
  logic                    [31:0] ready_seed       [PORTS];
  logic        [PATTERN_BITS-1:0] ready_pattern    [PORTS];
  int                             ready_length     [PORTS];
  logic                           ready_load       [PORTS];

  initial begin
    reset_next       = 1'b1;
    reset_begin_next = 1'b0;
    reset_until      = 0;
    next_ctrl        = 0;
    for (int p = 0; p < PORTS; p++) begin
      pace_rate[p]     = 10_000;
      gap_percent[p]   = 0;
      gap_seed[p]      = '0;
      gap_load[p]      = 1'b0;
      ready_mode[p]    = READY_ON;
      ready_percent[p] = 100;
      ready_seed[p]    = '0;
      ready_pattern[p] = '0;
      ready_length[p]  = 0;
      ready_load[p]    = 1'b0;
    end
  end

  /* verilator lint_off BLKSEQ */  // model state updates in order within one edge
  always @(negedge clk) begin
    ctrl_cmd_t ctrl;
    bit        low;

    cycle <= cycle + 1;
    for (int p = 0; p < PORTS; p++) begin
      ready_load[p] <= 1'b0;
      gap_load[p]   <= 1'b0;
    end

    // Decisions below are for the edge after the coming one
    while (next_ctrl < ctrl_cmds.size() && ctrl_cmds[next_ctrl].start <= cycle + 2) begin
      ctrl = ctrl_cmds[next_ctrl];
      next_ctrl++;
      case (ctrl.kind)
        CTRL_PACE: pace_rate[ctrl.port] <= ctrl.rate;
        CTRL_GAPS: begin
          gap_percent[ctrl.port] <= ctrl.percent;
          gap_seed[ctrl.port]    <= ctrl.seed;
          gap_load[ctrl.port]    <= 1'b1;
        end
        CTRL_READY: begin
          ready_mode[ctrl.port]    <= ctrl.ready;
          ready_percent[ctrl.port] <= ctrl.percent;
          ready_seed[ctrl.port]    <= ctrl.seed;
          ready_pattern[ctrl.port] <= ctrl.pattern;
          ready_length[ctrl.port]  <= ctrl.pattern_length;
          ready_load[ctrl.port]    <= 1'b1;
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

    // Reset moves half a cycle before the edge, so disable iff sees the
    // value that the edge samples
    rst_n            <= !reset_next;
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Bus models
  // ---------------------------------------------------------------------------
  logic source_handshake[PORTS];
  logic source_pending  [PORTS];
  int   source_packets  [PORTS];
  logic sink_handshake  [PORTS];
  logic sink_busy       [PORTS];
  int   sink_packets    [PORTS];
  logic apb_completed;
  logic apb_pending;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    cpr_axis_source #(
        .PORT(p)
    ) u_source (
        .clk             (clk),
        .cycle           (cycle),
        .reset_begin_next(reset_begin_next),
        .pace_rate       (pace_rate[p]),
        .gap_percent     (gap_percent[p]),
        .gap_seed        (gap_seed[p]),
        .gap_load        (gap_load[p]),
        .tvalid          (s_tvalid[p]),
        .tready          (s_tready[p]),
        .tdata           (s_tdata[p]),
        .tkeep           (s_tkeep[p]),
        .tlast           (s_tlast[p]),
        .handshake       (source_handshake[p]),
        .pending         (source_pending[p]),
        .packets_sent    (source_packets[p])
    );

    cpr_axis_sink #(
        .PORT(p)
    ) u_sink (
        .clk             (clk),
        .rst_n           (rst_n),
        .cycle           (cycle),
        .dump            (1'b0),
        .ready_mode      (ready_mode[p]),
        .ready_percent   (ready_percent[p]),
        .ready_seed      (ready_seed[p]),
        .ready_pattern   (ready_pattern[p]),
        .ready_length    (ready_length[p]),
        .ready_load      (ready_load[p]),
        .tvalid          (m_tvalid[p]),
        .tready          (m_tready[p]),
        .tdata           (m_tdata[p]),
        .tkeep           (m_tkeep[p]),
        .tlast           (m_tlast[p]),
        .handshake       (sink_handshake[p]),
        .busy            (sink_busy[p]),
        .packets_received(sink_packets[p])
    );
  end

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

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  cpr_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s0_axis_tvalid(s_tvalid[0]),
      .s0_axis_tready(s_tready[0]),
      .s0_axis_tdata (s_tdata[0]),
      .s0_axis_tkeep (s_tkeep[0]),
      .s0_axis_tlast (s_tlast[0]),
      .s1_axis_tvalid(s_tvalid[1]),
      .s1_axis_tready(s_tready[1]),
      .s1_axis_tdata (s_tdata[1]),
      .s1_axis_tkeep (s_tkeep[1]),
      .s1_axis_tlast (s_tlast[1]),
      .s2_axis_tvalid(s_tvalid[2]),
      .s2_axis_tready(s_tready[2]),
      .s2_axis_tdata (s_tdata[2]),
      .s2_axis_tkeep (s_tkeep[2]),
      .s2_axis_tlast (s_tlast[2]),
      .s3_axis_tvalid(s_tvalid[3]),
      .s3_axis_tready(s_tready[3]),
      .s3_axis_tdata (s_tdata[3]),
      .s3_axis_tkeep (s_tkeep[3]),
      .s3_axis_tlast (s_tlast[3]),
      .m0_axis_tvalid(m_tvalid[0]),
      .m0_axis_tready(m_tready[0]),
      .m0_axis_tdata (m_tdata[0]),
      .m0_axis_tkeep (m_tkeep[0]),
      .m0_axis_tlast (m_tlast[0]),
      .m1_axis_tvalid(m_tvalid[1]),
      .m1_axis_tready(m_tready[1]),
      .m1_axis_tdata (m_tdata[1]),
      .m1_axis_tkeep (m_tkeep[1]),
      .m1_axis_tlast (m_tlast[1]),
      .m2_axis_tvalid(m_tvalid[2]),
      .m2_axis_tready(m_tready[2]),
      .m2_axis_tdata (m_tdata[2]),
      .m2_axis_tkeep (m_tkeep[2]),
      .m2_axis_tlast (m_tlast[2]),
      .m3_axis_tvalid(m_tvalid[3]),
      .m3_axis_tready(m_tready[3]),
      .m3_axis_tdata (m_tdata[3]),
      .m3_axis_tkeep (m_tkeep[3]),
      .m3_axis_tlast (m_tlast[3]),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // Interrupt log
  // ---------------------------------------------------------------------------
  logic irq_logged;

  initial irq_logged = 1'b0;

  always @(posedge clk) begin
    if (irq !== irq_logged) begin
      log_line($sformatf("irq %0d %0d", cycle, (irq === 1'b1) ? 1 : 0));
      irq_logged <= (irq === 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog, drain and finish
  // ---------------------------------------------------------------------------
  int stall_count;
  int idle_count;
  int settle_count;

  initial begin
    stall_count  = 0;
    idle_count   = 0;
    settle_count = 0;
  end

  function automatic void finish();
    int packets_in;
    int packets_out;

    packets_in  = 0;
    packets_out = 0;
    for (int p = 0; p < PORTS; p++) begin
      packets_in += source_packets[p];
      packets_out += sink_packets[p];
    end
    log_line($sformatf("end %0d", cycle));
    $fclose(log_fd);
    $display("tb_top: %0d cycles, %0d packets in, %0d packets out, %0d violations", cycle + 1,
             packets_in, packets_out, violations);
    if (violations != 0) $fatal(1, "tb_top: %0d violations", violations);
    $finish;
  endfunction

  /* verilator lint_off BLKSEQ */  // model state updates in order within one edge
  always @(posedge clk) begin
    bit progress;
    bit waiting;
    bit inputs_done;
    bit outputs_idle;

    progress     = apb_completed;
    waiting      = apb_pending;
    inputs_done  = !apb_pending;
    outputs_idle = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      progress     = progress || source_handshake[p] || sink_handshake[p];
      waiting      = waiting || source_pending[p];
      inputs_done  = inputs_done && !source_pending[p];
      outputs_idle = outputs_idle && !sink_busy[p];
    end
    if (cycle > end_time) waiting = waiting || !outputs_idle;

    if (rst_n !== 1'b1 || !waiting || progress) begin
      stall_count = 0;
    end else begin
      stall_count++;
      if (stall_count >= watchdog_cycles) begin
        violation(cycle, $sformatf("watchdog: no handshake for %0d cycles", watchdog_cycles));
        finish();
      end
    end

    if (cycle > end_time && inputs_done) begin
      idle_count = outputs_idle ? idle_count + 1 : 0;
      settle_count++;
      if (idle_count >= drain_cycles) begin
        finish();
      end else if (settle_count >= drain_cycles + watchdog_cycles) begin
        violation(cycle, $sformatf(
                  "outputs still busy %0d cycles after the inputs finished", settle_count));
        finish();
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
