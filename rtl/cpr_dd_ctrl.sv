// =============================================================================
// cpr_dd_ctrl.sv : engine APB4 registers, commands, counters and interrupt
// =============================================================================

module cpr_dd_ctrl
  import cpr_dd_pkg::*;
#(
    parameter int CHANNELS = CHANNELS_FULL,
    parameter int KLIM_MAX = KLIM_MAX_FULL
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [APB_ADDR_BITS-1:0] paddr,
    input  logic [             31:0] pwdata,
    input  logic [              3:0] pstrb,
    input  logic [              2:0] pprot,
    output logic                     pready,
    output logic [             31:0] prdata,
    output logic                     pslverr,

    output config_t cfg,
    output logic    restart,

    cpr_dd_table_if.control  tables,
    cpr_dd_mean_if.control   means,
    // Only running, newest and next_output are shown in registers
    /* verilator lint_off UNUSEDSIGNAL */
    cpr_dd_commit_if.monitor progress,
    /* verilator lint_on UNUSEDSIGNAL */

    input events_t events,
    input logic    disabled_verdict,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Sizes and reset values
  // ---------------------------------------------------------------------------
  localparam int SCALES = WIDTHS_FULL;
  localparam int COUNTER_INDEX_BITS = $clog2(COUNTERS);
  localparam int SCALE_INDEX_BITS = $clog2(SCALES);
  localparam int DATA_WORDS = 2;
  localparam int TABLE_ID_LSB = 16;
  localparam int ENABLE_BIT = 0;
  localparam int MEAN_HIGH_BITS = MEAN_BITS - 32;
  localparam int PRIMED_BIT = 31;

  // The reset KLIM is held within the build's KLIM_MAX
  localparam logic [31:0] KLIM_START = (KLIM_RESET > 32'(KLIM_MAX)) ? 32'(KLIM_MAX) : KLIM_RESET;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic        [                   7:0]       version_q;
  size_code_e                                 size_q;
  log2_t                                      inputs_log2_q;
  log2_t                                      channels_log2_q;
  shift_t                                     power_shift_q;
  shift_t                                     norm_shift_q;
  rate_t                                      mean_rate_q;
  d0_t                                        d0_q;
  klim_t                                      klim_q;
  logic        [         JUMP_BITS-1:0]       jump_q;
  logic        [   INPUT_STOP_BITS-1:0]       input_stop_q;
  figure_t                                    thresh_q;
  run_length_t                                run_max_q;
  scale_t      [            SCALES-1:0]       scale_q;
  logic                                       enable_q;
  seq_t                                       commit_seq_q;
  logic        [            CAUSES-1:0]       irq_status_q;
  logic        [            CAUSES-1:0]       irq_enable_q;
  logic                                       irq_q;
  logic        [    MAP_INDEX_BITS-1:0]       table_index_q;
  table_id_e                                  table_id_q;
  logic        [        DATA_WORDS-1:0][31:0] table_data_q;
  logic                                       last_refused_q;
  logic                                       last_late_q;
  logic        [                  31:0]       count           [COUNTERS];

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic                                       access_phase;
  logic        [     APB_ADDR_BITS-1:0]       address;
  logic        [     APB_ADDR_BITS-1:0]       scale_offset;
  logic        [     APB_ADDR_BITS-1:0]       counter_offset;
  logic        [     APB_ADDR_BITS-1:0]       data_offset;
  logic        [  SCALE_INDEX_BITS-1:0]       scale_index;
  logic        [COUNTER_INDEX_BITS-1:0]       counter_index;
  logic                                       data_index;
  logic                                       full_strobe;
  logic                                       is_scale;
  logic                                       is_counter;
  logic                                       is_table_data;
  logic                                       is_command;
  logic                                       is_table_op;

  assign access_phase = rst_n && psel && penable;
  assign address = {paddr[APB_ADDR_BITS-1:2], 2'b00};
  assign full_strobe = pstrb == 4'hF;
  assign is_command = address == REG_COMMAND;
  assign is_table_op = address == REG_TABLE_OP;

  assign scale_offset = address - REG_SCALE;
  assign counter_offset = address - REG_COUNTER;
  assign data_offset = address - REG_TABLE_DATA;
  assign scale_index = scale_offset[SCALE_INDEX_BITS+1:2];
  assign counter_index = counter_offset[COUNTER_INDEX_BITS+1:2];
  assign data_index = data_offset[2];
  assign is_scale = (address >= REG_SCALE) && (address < REG_SCALE + 12'(4 * SCALES));
  assign is_counter = (address >= REG_COUNTER) && (address < REG_COUNTER + 12'(4 * COUNTERS));
  assign is_table_data  = (address >= REG_TABLE_DATA)
                       && (address < REG_TABLE_DATA + 12'(4 * DATA_WORDS));

  // pprot carries no meaning here, and registers are words
  logic unused_inputs;
  assign unused_inputs = ^{
    pprot,
    paddr[1:0],
    scale_offset[APB_ADDR_BITS-1:SCALE_INDEX_BITS+2],
    scale_offset[1:0],
    counter_offset[APB_ADDR_BITS-1:COUNTER_INDEX_BITS+2],
    counter_offset[1:0],
    data_offset[APB_ADDR_BITS-1:3],
    data_offset[1:0]
  };

  // ---------------------------------------------------------------------------
  // Register read values
  // ---------------------------------------------------------------------------
  logic [31:0] status_value;
  logic [31:0] register_value;
  logic        register_known;
  logic        register_read_only;

  always_comb begin
    status_value                               = '0;
    status_value[STATUS_BUSY]                  = tables.busy;
    status_value[STATUS_ARMED]                 = tables.armed;
    status_value[STATUS_H_VALID]               = tables.h_valid;
    status_value[STATUS_CLEARED]               = tables.cleared;
    status_value[STATUS_REFUSED]               = last_refused_q;
    status_value[STATUS_LATE]                  = last_late_q;
    status_value[STATUS_EARLY]                 = tables.early;
    status_value[STATUS_RUNNING]               = progress.running;
    status_value[STATUS_EPOCH_LSB+:EPOCH_BITS] = tables.epoch;
  end

  always_comb begin
    register_value     = '0;
    register_known     = 1'b1;
    register_read_only = 1'b0;
    if (is_counter) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (counter_index == COUNTER_INDEX_BITS'(counter)) begin
          register_value = count[counter];
        end
      end
    end else if (is_scale) begin
      for (int scale = 0; scale < SCALES; scale++) begin
        if (scale_index == SCALE_INDEX_BITS'(scale)) begin
          register_value = 32'(scale_q[scale]);
        end
      end
    end else if (is_table_data) begin
      register_value = table_data_q[data_index];
    end else begin
      case (address)
        REG_ID: begin
          register_value     = ENGINE_ID;
          register_read_only = 1'b1;
        end
        REG_RUN:        register_value = {16'd0, version_q, 6'd0, size_q};
        REG_LAYOUT:     register_value = {21'd0, channels_log2_q, 5'd0, inputs_log2_q};
        REG_PSHIFT:     register_value = 32'(power_shift_q);
        REG_NSHIFT:     register_value = 32'(norm_shift_q);
        REG_MEAN_RATE:  register_value = 32'(mean_rate_q);
        REG_D0:         register_value = 32'(d0_q);
        REG_KLIM:       register_value = 32'(klim_q);
        REG_JUMP:       register_value = 32'(jump_q);
        REG_INPUT_STOP: register_value = 32'(input_stop_q);
        REG_THRESH:     register_value = {16'd0, thresh_q};
        REG_RUN_MAX:    register_value = 32'(run_max_q);
        REG_CONTROL:    register_value = 32'(enable_q);
        REG_COMMIT_SEQ: register_value = commit_seq_q;
        REG_COMMAND:    register_value = '0;
        REG_STATUS: begin
          register_value     = status_value;
          register_read_only = 1'b1;
        end
        REG_HIGHEST: begin
          register_value     = tables.h_valid ? tables.highest : '0;
          register_read_only = 1'b1;
        end
        REG_BOUNDARY: begin
          register_value     = tables.boundary;
          register_read_only = 1'b1;
        end
        REG_NEWEST: begin
          register_value     = progress.running ? progress.newest : '0;
          register_read_only = 1'b1;
        end
        REG_NEXT_OUTPUT: begin
          register_value     = progress.running ? progress.next_output : '0;
          register_read_only = 1'b1;
        end
        REG_EXPECT: begin
          register_value[EXPECT_BITS-1:0] = tables.expect_active;
          register_value[16+:EXPECT_BITS] = tables.expect_shadow;
          register_read_only              = 1'b1;
        end
        REG_IRQ_STATUS: register_value = 32'(irq_status_q);
        REG_IRQ_ENABLE: register_value = 32'(irq_enable_q);
        REG_TABLE_INDEX: begin
          register_value[MAP_INDEX_BITS-1:0] = table_index_q;
          register_value[TABLE_ID_LSB+:2]    = table_id_q;
        end
        REG_TABLE_OP:   register_value = '0;
        default:        register_known = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Write rules
  // ---------------------------------------------------------------------------
  logic [31:0] merged;
  logic        locked;
  logic        write_refused;
  logic        register_write;

  // T >= 8 and A T >= 32: log2 A + log2 C <= p and log2 C <= p - 2
  function automatic logic layout_fits(input logic [1:0] size, input log2_t inputs_log2,
                                       input log2_t channels_log2);
    logic [3:0] payload;
    payload = 4'(payload_log2(size_code_e'(size)));
    return (4'(inputs_log2) + 4'(channels_log2) <= payload)
        && (4'(channels_log2) + 4'd2 <= payload);
  endfunction

  assign merged = cpr_apb_pkg::merge_write(register_value, pwdata, pstrb);
  assign locked = enable_q;

  // A write to an address outside the map is ignored without an error
  always_comb begin
    write_refused = 1'b0;
    if (!register_known) begin
      write_refused = 1'b0;
    end else if (register_read_only) begin
      write_refused = 1'b1;
    end else if (is_counter || is_command || is_table_op) begin
      write_refused = !full_strobe;
    end else begin
      case (address)
        REG_RUN: begin
          write_refused = locked || (merged[1:0] == SIZE_NONE) ||
              !layout_fits(merged[1:0], inputs_log2_q, channels_log2_q);
        end
        REG_LAYOUT: begin
          write_refused = locked || !layout_fits(size_q, merged[2:0], merged[10:8]);
        end
        REG_PSHIFT:    write_refused = locked;
        REG_NSHIFT:    write_refused = locked;
        REG_MEAN_RATE: write_refused = locked;
        REG_D0:        write_refused = locked;
        REG_KLIM:      write_refused = locked || (32'(merged[KLIM_BITS-1:0]) > 32'(KLIM_MAX));
        REG_JUMP:      write_refused = locked || (merged[JUMP_BITS-1:0] == '0);
        REG_RUN_MAX:   write_refused = merged[RUN_BITS-1:0] == '0;
        default:       write_refused = 1'b0;
      endcase
    end
  end

  assign register_write = access_phase && pwrite && register_known && !write_refused
                       && !is_command && !is_table_op && !is_counter;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      version_q       <= RUN_RESET[15:8];
      size_q          <= size_code_e'(RUN_RESET[1:0]);
      inputs_log2_q   <= LAYOUT_RESET[2:0];
      channels_log2_q <= LAYOUT_RESET[10:8];
      power_shift_q   <= PSHIFT_RESET[SHIFT_BITS-1:0];
      norm_shift_q    <= NSHIFT_RESET[SHIFT_BITS-1:0];
      mean_rate_q     <= MEAN_RATE_RESET[RATE_BITS-1:0];
      d0_q            <= D0_RESET[D0_BITS-1:0];
      klim_q          <= KLIM_START[KLIM_BITS-1:0];
      jump_q          <= JUMP_RESET[JUMP_BITS-1:0];
      input_stop_q    <= INPUT_STOP_RESET[INPUT_STOP_BITS-1:0];
      thresh_q        <= THRESH_RESET[FIGURE_BITS-1:0];
      run_max_q       <= RUN_MAX_RESET[RUN_BITS-1:0];
      scale_q         <= {SCALES{SCALE_RESET[SCALE_BITS-1:0]}};
      enable_q        <= 1'b0;
      commit_seq_q    <= '0;
      irq_enable_q    <= '0;
      table_index_q   <= '0;
      table_id_q      <= TABLE_MAP;
    end else if (register_write) begin
      if (is_scale) begin
        scale_q[scale_index] <= merged[SCALE_BITS-1:0];
      end
      case (address)
        REG_RUN: begin
          size_q    <= size_code_e'(merged[1:0]);
          version_q <= merged[15:8];
        end
        REG_LAYOUT: begin
          inputs_log2_q   <= merged[2:0];
          channels_log2_q <= merged[10:8];
        end
        REG_PSHIFT:     power_shift_q <= merged[SHIFT_BITS-1:0];
        REG_NSHIFT:     norm_shift_q <= merged[SHIFT_BITS-1:0];
        REG_MEAN_RATE:  mean_rate_q <= merged[RATE_BITS-1:0];
        REG_D0:         d0_q <= merged[D0_BITS-1:0];
        REG_KLIM:       klim_q <= merged[KLIM_BITS-1:0];
        REG_JUMP:       jump_q <= merged[JUMP_BITS-1:0];
        REG_INPUT_STOP: input_stop_q <= merged[INPUT_STOP_BITS-1:0];
        REG_THRESH:     thresh_q <= merged[FIGURE_BITS-1:0];
        REG_RUN_MAX:    run_max_q <= merged[RUN_BITS-1:0];
        REG_CONTROL:    enable_q <= merged[ENABLE_BIT];
        REG_COMMIT_SEQ: commit_seq_q <= merged;
        REG_IRQ_ENABLE: irq_enable_q <= merged[CAUSES-1:0];
        REG_TABLE_INDEX: begin
          table_index_q <= merged[MAP_INDEX_BITS-1:0];
          table_id_q    <= table_id_e'(merged[TABLE_ID_LSB+:2]);
        end
        default:        ;
      endcase
    end
  end

  assign cfg = '{
          version: version_q,
          size: size_q,
          inputs_log2: inputs_log2_q,
          channels_log2: channels_log2_q,
          power_shift: power_shift_q,
          norm_shift: norm_shift_q,
          mean_rate: mean_rate_q,
          d0: d0_q,
          klim: klim_q,
          jump: jump_q,
          input_stop: input_stop_q,
          thresh: thresh_q,
          run_max: run_max_q,
          scales: scale_q,
          enable: enable_q
      };

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  // A command waits for the clear after reset. The commit goes to the tables
  // as a one-cycle request and completes with their done pulse. The restart
  // of a re-base leaves with that request, so the tables see it first.
  logic command_write;
  logic command_start;
  logic command_complete;
  logic command_commit;
  logic command_refused;
  logic command_sent_q;
  logic enable_falling;
  logic counters_clear_all;

  assign command_write = access_phase && pwrite && is_command && full_strobe;
  assign command_commit = pwdata[COMMAND_COMMIT];
  assign command_start = command_write && tables.cleared && !command_sent_q;
  assign command_complete = command_write && tables.cleared
                         && (!command_commit || tables.command_done);
  assign command_refused = command_complete && command_commit && tables.command_refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_sent_q <= 1'b0;
    end else if (command_complete) begin
      command_sent_q <= 1'b0;
    end else if (command_start) begin
      command_sent_q <= 1'b1;
    end
  end

  assign tables.command_valid = command_start && command_commit;
  assign tables.command_commit = command_commit;
  assign tables.command_rebase = pwdata[COMMAND_REBASE];
  assign tables.commit_seq = commit_seq_q;

  assign enable_falling = register_write && (address == REG_CONTROL) && enable_q
                       && !merged[ENABLE_BIT];
  assign restart = (command_start && pwdata[COMMAND_REBASE]) || enable_falling;
  assign tables.restart = restart;

  assign counters_clear_all = command_complete && pwdata[COMMAND_CLEAR];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_refused_q <= 1'b0;
      last_late_q    <= 1'b0;
    end else if (command_complete && command_commit) begin
      last_refused_q <= tables.command_refused;
      if (!tables.command_refused) begin
        last_late_q <= tables.command_late;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table access through the staging words
  // ---------------------------------------------------------------------------
  // Operation 0 and the operations refused here complete once the clear is
  // done. Mean reads go to the bins, every other operation to the tables.
  logic      op_write;
  table_op_e op;
  logic      op_shadow;
  logic      op_local;
  logic      op_refused_here;
  logic      op_mean;
  logic      op_read;
  logic      op_start;
  logic      op_sent_q;
  logic      op_done;
  logic      op_error;
  logic      op_complete;
  logic      op_load;

  assign op_write = access_phase && pwrite && is_table_op && full_strobe;
  assign op = table_op_e'(pwdata[1:0]);
  assign op_shadow = (op == TABLE_OP_WRITE) || (op == TABLE_OP_READ_SHADOW);
  assign op_read = (op == TABLE_OP_READ_ACTIVE) || (op == TABLE_OP_READ_SHADOW);
  assign op_mean = table_id_q == TABLE_MEAN;
  assign op_refused_here = (op_mean && op_shadow)
      || ((table_id_q != TABLE_MAP) && (32'(table_index_q) >= 32'(CHANNELS)));
  assign op_local = (op == TABLE_OP_NONE) || op_refused_here;

  assign op_start = op_write && tables.cleared && !op_local && !op_sent_q;
  assign op_done = op_mean ? means.done : tables.op_done;
  assign op_error = op_local ? op_refused_here : !op_mean && tables.op_error;
  assign op_complete = op_write && tables.cleared && (op_local || op_done);
  assign op_load = op_complete && !op_local && op_read && !op_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_sent_q <= 1'b0;
    end else if (op_complete) begin
      op_sent_q <= 1'b0;
    end else if (op_start) begin
      op_sent_q <= 1'b1;
    end
  end

  assign tables.op_valid   = op_start && !op_mean;
  assign tables.op         = op;
  assign tables.table_id   = table_id_q;
  assign tables.index      = table_index_q;
  assign tables.write_data = table_data_q;

  assign means.read        = op_start && op_mean;
  assign means.channel     = table_index_q[7:0];

  logic [DATA_WORDS-1:0][31:0] read_words;

  always_comb begin
    if (op_mean) begin
      read_words                        = '0;
      read_words[0]                     = means.mean[31:0];
      read_words[1][MEAN_HIGH_BITS-1:0] = means.mean[MEAN_BITS-1:32];
      read_words[1][PRIMED_BIT]         = means.primed;
    end else begin
      read_words = tables.read_data;
    end
  end

  for (genvar word = 0; word < DATA_WORDS; word++) begin : g_table_data
    logic data_write;

    assign data_write = register_write && is_table_data && (data_index == 1'(word));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        table_data_q[word] <= '0;
      end else if (op_load) begin
        table_data_q[word] <= read_words[word];
      end else if (data_write) begin
        table_data_q[word] <= merged;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB response
  // ---------------------------------------------------------------------------
  always_comb begin
    pready  = 1'b0;
    pslverr = 1'b0;
    prdata  = '0;
    if (access_phase) begin
      if (command_write) begin
        pready  = command_complete;
        pslverr = command_refused;
      end else if (op_write) begin
        pready  = op_complete;
        pslverr = op_complete && op_error;
      end else if (pwrite) begin
        pready  = 1'b1;
        pslverr = write_refused;
      end else begin
        pready = 1'b1;
        prdata = register_value;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [31:0] step          [COUNTERS];
  logic        counter_clear;

  always_comb begin
    step[COUNT_PACKETS_IN]        = 32'(events.packet_in);
    step[COUNT_TAKEN]             = 32'(events.taken);
    step[COUNT_MALFORMED]         = 32'(events.malformed);
    step[COUNT_UNMAPPED]          = 32'(events.unmapped);
    step[COUNT_SEQ_ERROR]         = 32'(events.seq_error);
    step[COUNT_LATE]              = 32'(events.late);
    step[COUNT_DUPLICATE]         = 32'(events.duplicate);
    step[COUNT_FILL]              = 32'(events.fill);
    step[COUNT_DISABLED]          = 32'(events.disabled) + 32'(disabled_verdict);
    step[COUNT_MISSING]           = events.missing;
    step[COUNT_SATURATED]         = 32'(events.saturated);
    step[COUNT_CLAMPED]           = 32'(events.clamped);
    step[COUNT_SKIPPED]           = events.skipped;
    step[COUNT_RECORDS]           = 32'(events.record);
    step[COUNT_RECORD_DROPS]      = 32'(events.record_drop);
    step[COUNT_LATE_COMMITS]      = 32'(events.late_commit);
    step[COUNT_REFUSED]           = 32'(events.refused);
    step[COUNT_EARLY_COMMITS]     = 32'(events.early_commit);
    step[COUNT_DISCARDED_BINS]    = 32'(events.discarded_bins);
    step[COUNT_DISCARDED_OUTPUTS] = events.discarded_outputs;
  end

  assign counter_clear = access_phase && pwrite && is_counter && full_strobe;

  cpr_dd_ctrl_counters #(
      .INDEX_BITS(COUNTER_INDEX_BITS)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .clear_valid(counter_clear),
      .clear_index(counter_index),
      .clear_all  (counters_clear_all),
      .count      (count)
  );

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic [CAUSES-1:0] irq_set;
  logic [CAUSES-1:0] irq_clear;
  logic [CAUSES-1:0] clear_mask;
  logic [CAUSES-1:0] irq_status_next;
  logic [CAUSES-1:0] irq_enable_next;

  always_comb begin
    irq_set                    = '0;
    irq_set[CAUSE_COMMIT_DONE] = events.commit_done;
    irq_set[CAUSE_REFUSED]     = events.refused;
    irq_set[CAUSE_LATE_COMMIT] = events.late_commit;
    irq_set[CAUSE_MALFORMED]   = events.malformed;
    irq_set[CAUSE_UNMAPPED]    = events.unmapped;
    irq_set[CAUSE_SEQ_ERROR]   = events.seq_error;
    irq_set[CAUSE_LATE]        = events.late;
    irq_set[CAUSE_DUPLICATE]   = events.duplicate;
    irq_set[CAUSE_MISSING]     = events.missing != '0;
    irq_set[CAUSE_SKIP]        = events.skipped != '0;
    irq_set[CAUSE_CLAMP]       = events.clamped != '0;
    irq_set[CAUSE_SATURATION]  = events.saturated != '0;
    irq_set[CAUSE_RECORD]      = events.record;
    irq_set[CAUSE_RECORD_DROP] = events.record_drop;
  end

  assign clear_mask = CAUSES'(cpr_apb_pkg::strobe_mask(pstrb));
  assign irq_clear = (register_write && (address == REG_IRQ_STATUS))
                   ? pwdata[CAUSES-1:0] & clear_mask
                   : '0;

  // A cause set by an event stays set through a clear of the same cycle. irq
  // is taken from the next values, so it always equals the OR of the enabled
  // causes that the registers show.
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_next = (register_write && (address == REG_IRQ_ENABLE))
                         ? merged[CAUSES-1:0]
                         : irq_enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_q && rst_n;

endmodule
