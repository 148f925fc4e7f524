// =============================================================================
// tb_fdw_top.sv : top-level testbench of the weighting engine
// =============================================================================

module tb_fdw_top;

  import cpr_tb_pkg::*;
  import cpr_fdw_tb_pkg::read_stimulus;

  localparam int RESET_CYCLES = 32;
  localparam int DRAIN_DEFAULT = 2_000;
  localparam int WATCHDOG_DEFAULT = 100_000;
  localparam int PACE_DEFAULT = 10_000;

  // ---------------------------------------------------------------------------
  // Clock, cycle count, plusargs
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic dump;
  int   cycle;
  int   drain_cycles;
  int   watchdog_cycles;

  initial begin
    string stim_file;
    string log_file;
    int    dump_flag;

    clk   = 1'b1;
    rst_n = 1'b0;
    cycle = -RESET_CYCLES - 1;
    if (!$value$plusargs("stim=%s", stim_file)) $fatal(1, "+stim=FILE is required");
    if (!$value$plusargs("log=%s", log_file)) log_file = "observed.log";
    if (!$value$plusargs("dump=%d", dump_flag)) dump_flag = 0;
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = DRAIN_DEFAULT;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = WATCHDOG_DEFAULT;
    dump = (dump_flag != 0);

    cpr_tb_pkg::crc_init();
    read_stimulus(stim_file);
    cpr_tb_pkg::log_fd = $fopen(log_file, "w");
    if (cpr_tb_pkg::log_fd == 0) $fatal(1, "log file '%s' cannot be opened", log_file);
  end

  // Time is counted in cycles, so the period is two units of any timescale
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Bus signals
  // ---------------------------------------------------------------------------
  logic                           s_tvalid;
  logic                           s_tready;
  beat_t                          s_tdata;
  logic        [            31:0] s_tkeep;
  logic                           s_tlast;
  logic                           m_tvalid;
  logic                           m_tready;
  beat_t                          m_tdata;
  logic        [            31:0] m_tkeep;
  logic                           m_tlast;

  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic        [            13:0] paddr;
  logic        [            31:0] pwdata;
  logic        [             3:0] pstrb;
  logic        [             2:0] pprot;
  logic                           pready;
  logic        [            31:0] prdata;
  logic                           pslverr;
  logic                           irq;

  // ---------------------------------------------------------------------------
  // Scheduler: controls and reset change at the falling edge
  // ---------------------------------------------------------------------------
  logic                           reset_next;
  logic                           reset_begin_next;
  int                             reset_until;
  int                             next_ctrl;
  int                             pace_rate;
  int                             gap_percent;
  logic        [            31:0] gap_seed;
  logic                           gap_load;
  ready_mode_e                    ready_mode;
  int                             ready_percent;
  logic        [            31:0] ready_seed;
  logic        [PATTERN_BITS-1:0] ready_pattern;
  int                             ready_length;
  logic                           ready_load;

  initial begin
    reset_next       = 1'b1;
    reset_begin_next = 1'b0;
    reset_until      = 0;
    next_ctrl        = 0;
    pace_rate        = PACE_DEFAULT;
    gap_percent      = 0;
    gap_seed         = '0;
    gap_load         = 1'b0;
    ready_mode       = READY_ON;
    ready_percent    = 100;
    ready_seed       = '0;
    ready_pattern    = '0;
    ready_length     = 0;
    ready_load       = 1'b0;
  end

  /* verilator lint_off BLKSEQ */  // model state updates in order within one edge
  always @(negedge clk) begin
    ctrl_cmd_t ctrl;
    bit        low;

    cycle      <= cycle + 1;
    ready_load <= 1'b0;
    gap_load   <= 1'b0;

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
        CTRL_READY: begin
          ready_mode    <= ctrl.ready;
          ready_percent <= ctrl.percent;
          ready_seed    <= ctrl.seed;
          ready_pattern <= ctrl.pattern;
          ready_length  <= ctrl.pattern_length;
          ready_load    <= 1'b1;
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
  int   sink_packets;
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
      .tdata           (s_tdata),
      .tkeep           (s_tkeep),
      .tlast           (s_tlast),
      .handshake       (source_handshake),
      .pending         (source_pending),
      .packets_sent    (source_packets)
  );

  cpr_axis_sink #(
      .PORT       (0),
      .SINGLE_PORT(1)
  ) u_sink (
      .clk             (clk),
      .rst_n           (rst_n),
      .cycle           (cycle),
      .dump            (dump),
      .ready_mode      (ready_mode),
      .ready_percent   (ready_percent),
      .ready_seed      (ready_seed),
      .ready_pattern   (ready_pattern),
      .ready_length    (ready_length),
      .ready_load      (ready_load),
      .tvalid          (m_tvalid),
      .tready          (m_tready),
      .tdata           (m_tdata),
      .tkeep           (m_tkeep),
      .tlast           (m_tlast),
      .handshake       (sink_handshake),
      .busy            (sink_busy),
      .packets_received(sink_packets)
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

  cpr_fdw_port_check u_port_check (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycle   (cycle),
      .s_tready(s_tready),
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
  // Design under test
  // ---------------------------------------------------------------------------
  cpr_fdw_top u_dut (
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
      .m_axis_tkeep (m_tkeep),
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
  // Counter deposits, at the falling edge of their cycle
  // ---------------------------------------------------------------------------
  // The counter registers load only with an event or a clear, so a value
  // written here stays until the next one. The paths are those of the
  // Weighting Engine Microarchitecture.
  int deposit_next;

  initial deposit_next = 0;

  always @(negedge clk) begin
    while (deposit_next < ctrl_cmds.size() && ctrl_cmds[deposit_next].start <= cycle) begin
      if (ctrl_cmds[deposit_next].kind == CTRL_DEPOSIT && ctrl_cmds[deposit_next].start == cycle
          && rst_n === 1'b1) begin
        deposit(ctrl_cmds[deposit_next].port, ctrl_cmds[deposit_next].seed);
      end
      deposit_next++;
    end
  end

  task automatic deposit(int index, logic [31:0] value);
    case (index)
      0: u_dut.u_ctrl.u_counters.g_counter[0].value_q = value;
      1: u_dut.u_ctrl.u_counters.g_counter[1].value_q = value;
      2: u_dut.u_ctrl.u_counters.g_counter[2].value_q = value;
      3: u_dut.u_ctrl.u_counters.g_counter[3].value_q = value;
      4: u_dut.u_ctrl.u_counters.g_counter[4].value_q = value;
      5: u_dut.u_ctrl.u_counters.g_counter[5].value_q = value;
      6: u_dut.u_ctrl.u_counters.g_counter[6].value_q = value;
      7: u_dut.u_ctrl.u_counters.g_counter[7].value_q = value;
      8: u_dut.u_ctrl.u_counters.g_counter[8].value_q = value;
      9: u_dut.u_ctrl.u_counters.g_counter[9].value_q = value;
      default: ;
    endcase
    log_line($sformatf("deposit %0d %0d %08h", cycle, index, value));
  endtask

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
  // Input tready low outside reset, logged as runs
  // ---------------------------------------------------------------------------
  int hold_first;

  initial hold_first = -1;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && s_tready !== 1'b1) begin
      if (hold_first < 0) hold_first <= cycle;
    end else if (hold_first >= 0) begin
      if (rst_n === 1'b1) log_line($sformatf("hold %0d %0d", hold_first, cycle - 1));
      hold_first <= -1;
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
    log_line($sformatf("end %0d", cycle));
    $fclose(cpr_tb_pkg::log_fd);
    $display("tb_fdw_top: %0d cycles, %0d packets in, %0d packets out, %0d violations", cycle + 1,
             source_packets, sink_packets, cpr_tb_pkg::violations);
    if (cpr_tb_pkg::violations != 0)
      $fatal(1, "tb_fdw_top: %0d violations", cpr_tb_pkg::violations);
    $finish;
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
        violation(cycle, $sformatf("watchdog: no handshake for %0d cycles", watchdog_cycles));
      end
    end

    if (cycle > end_time && inputs_done) begin
      idle_count = sink_busy ? 0 : idle_count + 1;
      settle_count++;
      if (idle_count >= drain_cycles) begin
        finish();
      end else if (settle_count >= drain_cycles + watchdog_cycles) begin
        violation(cycle, $sformatf(
                  "drain: output still busy %0d cycles after the inputs finished", settle_count));
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
