// =============================================================================
// cpr_ctrl.sv : APB4 registers, commands, counters and interrupt
// =============================================================================

module cpr_ctrl
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS   = 4,
    parameter int NUM_STREAMS = 64
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic             [APB_ADDR_BITS-1:0] paddr,
    input  logic             [             31:0] pwdata,
    input  logic             [              3:0] pstrb,
    input  logic             [              2:0] pprot,
    output logic                                 pready,
    output logic             [             31:0] prdata,
    output logic                                 pslverr,
    output config_t                              cfg,
           cpr_table_if.ctrl                     table_bus,
           cpr_flush_if.ctrl                     flush,
    input  ingress_events_t                      ingress_events[NUM_PORTS],
    input  stream_events_t                       stream_events,
    input  egress_events_t                       egress_events [NUM_PORTS],
    input  remap_events_t                        remap_events,
    output logic                                 irq
);

  localparam int STEP_BITS = $clog2(NUM_PORTS + 2);
  localparam logic [PORTS_MAX-1:0] PORT_MASK = PORTS_MAX'((1 << NUM_PORTS) - 1);
  localparam logic [8:0] CAP_MAX = 9'd256;
  localparam logic [STREAM_BITS:0] STREAM_LIMIT = (STREAM_BITS + 1)'(NUM_STREAMS);
  localparam logic [1:0] REGION_REGS = 2'd0;
  localparam logic [1:0] REGION_SHADOW = REG_SHADOW_BASE[APB_ADDR_BITS-1:APB_ADDR_BITS-2];
  localparam logic [1:0] REGION_ACTIVE = REG_ACTIVE_BASE[APB_ADDR_BITS-1:APB_ADDR_BITS-2];

  typedef enum logic [1:0] {
    COMMAND_IDLE,
    COMMAND_WAIT,
    COMMAND_DONE
  } command_state_e;

  // pprot carries no meaning here, and registers are words
  logic unused_inputs;
  assign unused_inputs = ^{pprot, paddr[1:0]};

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  size_code_e                     size_code_q;
  logic       [              7:0] version_q;
  logic       [             15:0] prescaler_q;
  logic       [              4:0] lag_q;
  logic       [              9:0] timeout_q;
  logic       [              4:0] jump_q;
  logic       [             15:0] admit_q;
  logic       [              8:0] stream_cap_q;
  logic       [              8:0] output_cap_q;
  logic       [             19:0] stall_limit_q;
  logic       [    PORTS_MAX-1:0] output_enable_q;
  seq_t                           boundary_q;
  logic       [   IRQ_CAUSES-1:0] irq_status_q;
  logic       [   IRQ_CAUSES-1:0] irq_enable_q;
  logic                           irq_q;
  logic                           flush_error_q;
  logic       [             31:0] count           [COUNTERS];

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic                           access_phase;
  logic       [              1:0] region;
  logic       [APB_ADDR_BITS-1:0] address;
  logic       [             31:0] write_mask;
  logic                           is_command;
  logic                           is_counter;
  logic       [              3:0] counter_index;
  logic                           table_region;
  logic                           table_forward;

  assign access_phase = rst_n && psel && penable;
  assign region = paddr[APB_ADDR_BITS-1:APB_ADDR_BITS-2];
  assign address = {paddr[APB_ADDR_BITS-1:2], 2'b00};
  assign write_mask = cpr_apb_pkg::strobe_mask(pstrb);
  assign is_command = (region == REGION_REGS) && (address == REG_COMMAND);
  assign counter_index = address[5:2];
  assign is_counter    = (region == REGION_REGS)
                      && (address >= REG_COUNTER_BASE)
                      && (address < REG_COUNTER_BASE + APB_ADDR_BITS'(4 * COUNTERS));
  assign table_region = (region == REGION_SHADOW) || (region == REGION_ACTIVE);

  // Active writes and partial table writes are refused here without waiting
  assign table_forward = table_region
                      && (!pwrite || ((region == REGION_SHADOW) && (pstrb == 4'hF)));

  // ---------------------------------------------------------------------------
  // Register read values
  // ---------------------------------------------------------------------------
  logic [31:0] status_value;
  logic [31:0] register_value;
  logic        register_known;
  logic        register_read_only;

  always_comb begin
    status_value                               = '0;
    status_value[STATUS_ARMED_BIT]             = table_bus.armed;
    status_value[STATUS_RETIRING_BIT]          = table_bus.retiring;
    status_value[STATUS_COPYING_BIT]           = table_bus.copying;
    status_value[STATUS_FLUSH_BIT]             = flush.running;
    status_value[STATUS_G_VALID_BIT]           = table_bus.g_valid;
    status_value[STATUS_CLEARING_BIT]          = table_bus.clearing;
    status_value[STATUS_ATTACHED_BIT]          = table_bus.any_attached;
    status_value[STATUS_FLUSH_ERR_BIT]         = flush_error_q;
    status_value[STATUS_EPOCH_LSB+:EPOCH_BITS] = table_bus.epoch;
  end

  always_comb begin
    register_value     = '0;
    register_known     = 1'b1;
    register_read_only = 1'b0;
    if (is_counter) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (counter_index == 4'(counter)) begin
          register_value = count[counter];
        end
      end
    end else begin
      case (address)
        REG_ID: begin
          register_value     = ID_VALUE;
          register_read_only = 1'b1;
        end
        REG_RUN:         register_value = {16'd0, version_q, 6'd0, size_code_q};
        REG_TICK:        register_value = {16'd0, prescaler_q};
        REG_LAG:         register_value = {27'd0, lag_q};
        REG_TIMEOUT:     register_value = {22'd0, timeout_q};
        REG_JUMP:        register_value = {27'd0, jump_q};
        REG_ADMIT:       register_value = {16'd0, admit_q};
        REG_STREAM_CAP:  register_value = {23'd0, stream_cap_q};
        REG_OUTPUT_CAP:  register_value = {23'd0, output_cap_q};
        REG_STALL_LIMIT: register_value = {12'd0, stall_limit_q};
        REG_OUTPUT_EN:   register_value = {28'd0, output_enable_q};
        REG_BOUNDARY:    register_value = boundary_q;
        REG_COMMAND:     register_value = '0;
        REG_STATUS: begin
          register_value     = status_value;
          register_read_only = 1'b1;
        end
        REG_STATION_SEQ: begin
          register_value     = table_bus.g_valid ? table_bus.g : '0;
          register_read_only = 1'b1;
        end
        REG_ARMED_BOUNDARY: begin
          register_value     = table_bus.boundary;
          register_read_only = 1'b1;
        end
        REG_IRQ_STATUS:  register_value = {24'd0, irq_status_q};
        REG_IRQ_ENABLE:  register_value = {24'd0, irq_enable_q};
        REG_OUTPUT_STALL: begin
          for (int port = 0; port < NUM_PORTS; port++) begin
            register_value[port] = egress_events[port].stalled;
          end
          register_read_only = 1'b1;
        end
        default:         register_known = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  logic [31:0] merged;
  logic        locked_open;
  logic        register_access;
  logic        register_write;
  logic        write_refused;

  assign merged = cpr_apb_pkg::merge_write(register_value, pwdata, pstrb);
  assign locked_open     = !table_bus.any_attached
                        && !table_bus.armed
                        && !table_bus.retiring
                        && !table_bus.copying;
  assign register_access = access_phase && (region == REGION_REGS) && !is_command;

  always_comb begin
    write_refused = 1'b0;
    if (!register_known || register_read_only) begin
      write_refused = 1'b1;
    end else if (!is_counter) begin
      case (address)
        REG_RUN:        write_refused = !locked_open || (merged[1:0] == SIZE_NONE);
        REG_TICK:       write_refused = !locked_open || (merged[15:0] < 16'd2);
        REG_LAG: begin
          write_refused = !locked_open
                       || (merged[4:0] == '0)
                       || (merged[4:0] > 5'(LAG_MAX))
                       || (merged[4:0] < jump_q);
        end
        REG_TIMEOUT:    write_refused = (merged[9:0] == '0) || (merged[9:0] > 10'(TIMEOUT_MAX));
        REG_JUMP:       write_refused = (merged[4:0] == '0) || (merged[4:0] > lag_q);
        REG_ADMIT:      write_refused = merged[15:0] < 16'(ADMIT_MIN);
        REG_STREAM_CAP: write_refused = (merged[8:0] == '0) || (merged[8:0] > CAP_MAX);
        REG_OUTPUT_CAP: write_refused = (merged[8:0] == '0) || (merged[8:0] > CAP_MAX);
        default:        write_refused = 1'b0;
      endcase
    end
  end

  assign register_write = register_access && pwrite && !write_refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_code_q     <= CFG_SIZE_RESET;
      version_q       <= CFG_VERSION_RESET;
      prescaler_q     <= CFG_PRESCALER_RESET;
      lag_q           <= CFG_LAG_RESET;
      timeout_q       <= CFG_TIMEOUT_RESET;
      jump_q          <= CFG_JUMP_RESET;
      admit_q         <= CFG_ADMIT_RESET;
      stream_cap_q    <= CFG_STREAM_CAP_RESET;
      output_cap_q    <= CFG_OUTPUT_CAP_RESET;
      stall_limit_q   <= CFG_STALL_RESET;
      output_enable_q <= PORT_MASK;
      boundary_q      <= '0;
      irq_enable_q    <= '0;
    end else if (register_write && !is_counter) begin
      case (address)
        REG_RUN: begin
          size_code_q <= size_code_e'(merged[1:0]);
          version_q   <= merged[15:8];
        end
        REG_TICK:        prescaler_q <= merged[15:0];
        REG_LAG:         lag_q <= merged[4:0];
        REG_TIMEOUT:     timeout_q <= merged[9:0];
        REG_JUMP:        jump_q <= merged[4:0];
        REG_ADMIT:       admit_q <= merged[15:0];
        REG_STREAM_CAP:  stream_cap_q <= merged[8:0];
        REG_OUTPUT_CAP:  output_cap_q <= merged[8:0];
        REG_STALL_LIMIT: stall_limit_q <= merged[19:0];
        REG_OUTPUT_EN:   output_enable_q <= merged[PORTS_MAX-1:0] & PORT_MASK;
        REG_BOUNDARY:    boundary_q <= merged;
        REG_IRQ_ENABLE:  irq_enable_q <= merged[IRQ_CAUSES-1:0];
        default:         ;
      endcase
    end
  end

  assign cfg = '{
          size_code: size_code_q,
          version: version_q,
          tick_prescaler: prescaler_q,
          due_lag: lag_q,
          timeout: timeout_q,
          jump_limit: jump_q,
          admission_bound: admit_q,
          stream_cap: stream_cap_q,
          output_cap: output_cap_q,
          stall_limit: stall_limit_q,
          output_enable: output_enable_q
      };

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  command_state_e command_state_q;
  logic           command_flush_q;
  logic           command_error_q;
  logic           commit_valid_q;
  logic           flush_valid_q;
  stream_t        flush_stream_q;
  logic           command_malformed;
  logic           command_commit;
  logic           command_flush;
  logic           command_waits;
  logic           command_start;
  stream_t        command_stream;
  logic           command_stream_known;
  logic           command_answer;
  logic           command_answer_error;
  logic           refused_event;

  assign command_commit = pwdata[CMD_COMMIT_BIT];
  assign command_flush = pwdata[CMD_FLUSH_BIT];
  assign command_stream = pwdata[CMD_STREAM_LSB+:STREAM_BITS];
  assign command_stream_known = {1'b0, command_stream} < STREAM_LIMIT;
  assign command_malformed = (pstrb != 4'hF) || (command_commit && command_flush);
  assign command_waits        = is_command && pwrite && !command_malformed
                             && (command_commit || command_flush);
  assign command_start = access_phase && command_waits && (command_state_q == COMMAND_IDLE);

  always_comb begin
    command_answer       = 1'b0;
    command_answer_error = 1'b0;
    if (command_state_q == COMMAND_WAIT) begin
      if (command_flush_q) begin
        command_answer       = flush.cmd_ack;
        command_answer_error = flush.cmd_error;
      end else begin
        command_answer       = table_bus.commit_accepted || table_bus.commit_refused;
        command_answer_error = table_bus.commit_refused;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_state_q <= COMMAND_IDLE;
      command_flush_q <= 1'b0;
      command_error_q <= 1'b0;
      commit_valid_q  <= 1'b0;
      flush_valid_q   <= 1'b0;
      flush_stream_q  <= '0;
      flush_error_q   <= 1'b0;
    end else begin
      commit_valid_q <= 1'b0;
      flush_valid_q  <= 1'b0;
      case (command_state_q)
        COMMAND_IDLE: begin
          if (command_start) begin
            command_flush_q <= command_flush;
            if (command_flush && !command_stream_known) begin
              // Streams past NUM_STREAMS never reach the stream unit
              command_state_q <= COMMAND_DONE;
              command_error_q <= 1'b1;
              flush_error_q   <= 1'b1;
            end else begin
              command_state_q <= COMMAND_WAIT;
              commit_valid_q  <= command_commit;
              flush_valid_q   <= command_flush;
              flush_stream_q  <= command_stream;
            end
          end
        end
        COMMAND_WAIT: begin
          if (command_answer) begin
            command_state_q <= COMMAND_DONE;
            command_error_q <= command_answer_error;
            if (command_flush_q) begin
              flush_error_q <= command_answer_error;
            end
          end
        end
        default: begin
          command_state_q <= COMMAND_IDLE;
        end
      endcase
    end
  end

  assign refused_event = (command_start && command_flush && !command_stream_known)
                      || (command_answer && command_answer_error);

  assign table_bus.commit_valid = commit_valid_q;
  assign table_bus.commit_boundary = boundary_q;
  assign flush.cmd_valid = flush_valid_q;
  assign flush.cmd_stream = flush_stream_q;

  // ---------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------
  assign table_bus.access_valid = access_phase && table_forward;
  assign table_bus.access_write = pwrite;
  assign table_bus.access_active = (region == REGION_ACTIVE);
  assign table_bus.access_index = paddr[TABLE_INDEX_BITS+1:2];
  assign table_bus.access_wdata = pwdata;

  // ---------------------------------------------------------------------------
  // APB response
  // ---------------------------------------------------------------------------
  always_comb begin
    pready  = 1'b0;
    pslverr = 1'b0;
    prdata  = '0;
    if (access_phase) begin
      if (table_region) begin
        if (table_forward) begin
          pready  = table_bus.access_done;
          pslverr = table_bus.access_done && table_bus.access_error;
          prdata  = (table_bus.access_done && !pwrite) ? table_bus.access_rdata : '0;
        end else begin
          pready  = 1'b1;
          pslverr = 1'b1;
        end
      end else if (region != REGION_REGS) begin
        pready  = 1'b1;
        pslverr = 1'b1;
      end else if (command_waits) begin
        pready  = (command_state_q == COMMAND_DONE);
        pslverr = (command_state_q == COMMAND_DONE) && command_error_q;
      end else if (is_command) begin
        pready  = 1'b1;
        pslverr = pwrite && command_malformed;
      end else begin
        pready  = 1'b1;
        pslverr = pwrite ? write_refused : !register_known;
        prdata  = (!pwrite && register_known) ? register_value : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [STEP_BITS-1:0] step          [COUNTERS];
  logic                 counter_clear;

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      step[counter] = '0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      step[CNT_MALFORMED] += STEP_BITS'(ingress_events[port].malformed);
      step[CNT_UNROUTED] += STEP_BITS'(ingress_events[port].unrouted);
      step[CNT_SEQ_ERROR] += STEP_BITS'(ingress_events[port].seq_error);
      step[CNT_NO_SLOT] += STEP_BITS'(ingress_events[port].no_slot);
      step[CNT_LATE] += STEP_BITS'(ingress_events[port].late);
      step[CNT_DUPLICATE] += STEP_BITS'(ingress_events[port].duplicate);
      step[CNT_FILLS] += STEP_BITS'(egress_events[port].fill_sent);
      step[CNT_DISCARDED] += STEP_BITS'(egress_events[port].discarded);
    end
    step[CNT_LATE] += STEP_BITS'(stream_events.late);
    step[CNT_DUPLICATE] += STEP_BITS'(stream_events.duplicate);
    step[CNT_OVERRUN]      = STEP_BITS'(stream_events.overrun);
    step[CNT_LATE_COMMITS] = STEP_BITS'(remap_events.late_commit);
    step[CNT_REFUSED]      = STEP_BITS'(refused_event);
    step[CNT_FLUSHES]      = STEP_BITS'(stream_events.flush_done);
  end

  assign counter_clear = register_access && pwrite && is_counter;

  cpr_ctrl_counters #(
      .STEP_BITS(STEP_BITS)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .clear_valid(counter_clear),
      .clear_index(counter_index),
      .clear_mask (write_mask),
      .count      (count)
  );

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic [ NUM_PORTS-1:0] stalled;
  logic [ NUM_PORTS-1:0] stalled_q;
  logic [IRQ_CAUSES-1:0] irq_set;
  logic [IRQ_CAUSES-1:0] irq_clear;
  logic [IRQ_CAUSES-1:0] irq_status_next;
  logic [IRQ_CAUSES-1:0] irq_enable_next;

  always_comb begin
    irq_set = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      stalled[port] = egress_events[port].stalled;
      irq_set[IRQ_MALFORMED] |= ingress_events[port].malformed;
      irq_set[IRQ_SEQ_ERROR] |= ingress_events[port].seq_error;
      irq_set[IRQ_NO_SLOT] |= ingress_events[port].no_slot;
    end
    irq_set[IRQ_COMMIT_DONE]  = remap_events.commit_done;
    irq_set[IRQ_REFUSED]      = refused_event;
    irq_set[IRQ_LATE_COMMIT]  = remap_events.late_commit;
    irq_set[IRQ_OVERRUN]      = stream_events.overrun;
    irq_set[IRQ_OUTPUT_STALL] = |(stalled & ~stalled_q);
  end

  assign irq_clear = (register_write && (address == REG_IRQ_STATUS))
                   ? pwdata[IRQ_CAUSES-1:0] & write_mask[IRQ_CAUSES-1:0]
                   : '0;

  // The interrupt cause set by an event stays set through a clear of the same cycle
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_next = (register_write && (address == REG_IRQ_ENABLE))
                         ? merged[IRQ_CAUSES-1:0]
                         : irq_enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled_q    <= '0;
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      stalled_q    <= stalled;
      irq_status_q <= irq_status_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_q && rst_n;

endmodule
