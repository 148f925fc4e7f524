// =============================================================================
// cpr_fdw_ctrl.sv : engine APB4 registers, counters and interrupt
// =============================================================================

module cpr_fdw_ctrl
  import cpr_fdw_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        psel,
    input  logic                                        penable,
    input  logic                                        pwrite,
    input  logic                    [APB_ADDR_BITS-1:0] paddr,
    input  logic                    [             31:0] pwdata,
    input  logic                    [              3:0] pstrb,
    input  logic                    [              2:0] pprot,
    output logic                                        pready,
    output logic                    [             31:0] prdata,
    output logic                                        pslverr,
    output logic                                        irq,
    output config_t                                     cfg,
    output input_stop_t                                 input_stop_limit,
           cpr_fdw_table_if.control                     table_bus,
    input  logic                                        packet_in,
    input  logic                                        packet_out,
    input  logic                                        malformed,
    input  logic                                        seq_error,
    input  logic                                        unmapped,
    input  logic                                        stale,
    input  logic                                        range_error,
    input  logic                    [              3:0] saturated,
    input  logic                                        input_stop,
    input  logic                                        engine_idle
);

  localparam int STEP_BITS = 4;
  localparam int DATA_INDEX_BITS = 3;
  localparam int TABLE_INDEX_MODEL_BIT = 16;
  localparam int COMMAND_COMMIT_BIT = 0;
  localparam int COMMAND_REBASE_BIT = 1;

  localparam logic [7:0] VERSION_RESET = 8'h01;
  localparam size_code_e SIZE_RESET = SIZE_1024;
  localparam shift_t SHIFT_RESET = 5'd17;
  localparam logic [LAG_BITS-1:0] LAG_RESET = 16'h0010;
  localparam logic [JUMP_BITS-1:0] JUMP_RESET = 24'h00_0400;
  localparam logic [IDLE_BITS-1:0] IDLE_RESET = 24'h01_0000;
  localparam logic [INPUT_STOP_BITS-1:0] INPUT_STOP_RESET = 16'h0100;
  localparam logic [LAG_BITS-1:0] LAG_MAX = 16'h7FFF;
  localparam logic [JUMP_BITS-1:0] JUMP_MIN = 24'h00_0001;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic          [                7:0] version_q;
  size_code_e                          size_q;
  log2_t                               antennas_log2_q;
  log2_t                               channels_log2_q;
  shift_t                              shift_q;
  channel_step_t                       channel_step_q;
  logic          [       LAG_BITS-1:0] lag_q;
  logic          [      JUMP_BITS-1:0] jump_q;
  logic          [      IDLE_BITS-1:0] idle_q;
  input_stop_t                         input_stop_q;
  seq_t                                commit_seq_q;
  logic          [         CAUSES-1:0] irq_status_q;
  logic          [         CAUSES-1:0] irq_enable_q;
  logic                                irq_q;
  logic          [ MAP_INDEX_BITS-1:0] table_index_q;
  logic                                table_model_q;
  logic          [               31:0] table_data_q    [TABLE_DATA_WORDS];
  logic                                last_refused_q;
  logic                                last_late_q;
  logic          [               31:0] count           [        COUNTERS];

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic                                access_phase;
  logic          [  APB_ADDR_BITS-1:0] address;
  logic          [  APB_ADDR_BITS-1:0] data_offset;
  logic          [DATA_INDEX_BITS-1:0] data_index;
  logic          [         CAUSES-1:0] clear_mask;
  logic                                full_strobe;
  logic                                is_command;
  logic                                is_table_op;
  logic                                is_table_data;
  logic                                is_counter;
  logic          [                3:0] counter_index;

  assign access_phase = rst_n && psel && penable;
  assign address = {paddr[APB_ADDR_BITS-1:2], 2'b00};
  assign clear_mask = CAUSES'(cpr_apb_pkg::strobe_mask(pstrb));
  assign full_strobe = (pstrb == 4'hF);
  assign is_command = (address == REG_COMMAND);
  assign is_table_op = (address == REG_TABLE_OP);

  assign data_offset = address - REG_TABLE_DATA;
  assign data_index = data_offset[DATA_INDEX_BITS+1:2];
  assign is_table_data = (address >= REG_TABLE_DATA)
                      && (address < REG_TABLE_DATA + APB_ADDR_BITS'(4 * TABLE_DATA_WORDS));

  assign counter_index = address[5:2];

  // pprot carries no meaning here, and registers are words
  logic unused_inputs;
  assign unused_inputs = ^{
    pprot, paddr[1:0], data_offset[APB_ADDR_BITS-1:DATA_INDEX_BITS+2], data_offset[1:0]
  };
  assign is_counter = (address >= REG_COUNTER)
                   && (address < REG_COUNTER + APB_ADDR_BITS'(4 * COUNTERS));

  // ---------------------------------------------------------------------------
  // Register read values
  // ---------------------------------------------------------------------------
  logic [31:0] status_value;
  logic [31:0] register_value;
  logic        register_known;
  logic        register_read_only;

  // A commit stays busy through the cycle of its done pulse, so that busy
  // clears at the edge that sets the commit done cause. Commands and shadow
  // accesses of that cycle are refused here, as the tables would refuse them
  // one cycle earlier.
  logic        commit_closing;
  logic        commit_busy;

  assign commit_closing = table_bus.commit_done;
  assign commit_busy    = table_bus.commit_busy || commit_closing;

  always_comb begin
    status_value        = '0;
    status_value[0]     = commit_busy;
    status_value[1]     = table_bus.commit_armed;
    status_value[2]     = table_bus.highest_valid;
    status_value[3]     = table_bus.cleared;
    status_value[4]     = last_refused_q;
    status_value[5]     = last_late_q;
    status_value[31:16] = table_bus.epoch;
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
    end else if (is_table_data) begin
      for (int word = 0; word < TABLE_DATA_WORDS; word++) begin
        if (data_index == DATA_INDEX_BITS'(word)) begin
          register_value = table_data_q[word];
        end
      end
    end else begin
      case (address)
        REG_ID: begin
          register_value     = ENGINE_ID;
          register_read_only = 1'b1;
        end
        REG_RUN:          register_value = {16'd0, version_q, 6'd0, size_q};
        REG_LAYOUT:       register_value = {21'd0, channels_log2_q, 5'd0, antennas_log2_q};
        REG_SHIFT:        register_value = {27'd0, shift_q};
        REG_CHANNEL_STEP: register_value = channel_step_q;
        REG_LAG:          register_value = {16'd0, lag_q};
        REG_JUMP:         register_value = {8'd0, jump_q};
        REG_IDLE:         register_value = {8'd0, idle_q};
        REG_INPUT_STOP:   register_value = 32'(input_stop_q);
        REG_COMMIT_SEQ:   register_value = commit_seq_q;
        REG_COMMAND:      register_value = '0;
        REG_STATUS: begin
          register_value     = status_value;
          register_read_only = 1'b1;
        end
        REG_HIGHEST: begin
          register_value     = table_bus.highest_valid ? table_bus.highest : '0;
          register_read_only = 1'b1;
        end
        REG_BOUNDARY: begin
          register_value     = table_bus.boundary;
          register_read_only = 1'b1;
        end
        REG_IRQ_STATUS:   register_value = 32'(irq_status_q);
        REG_IRQ_ENABLE:   register_value = 32'(irq_enable_q);
        REG_TABLE_INDEX: begin
          register_value[MAP_INDEX_BITS-1:0]    = table_index_q;
          register_value[TABLE_INDEX_MODEL_BIT] = table_model_q;
        end
        REG_TABLE_OP:     register_value = '0;
        default:          register_known = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Write rules
  // ---------------------------------------------------------------------------
  logic [31:0] merged;
  logic        locked_open;
  logic [ 3:0] layout_with_run;
  logic [ 3:0] layout_with_layout;
  logic        register_write;
  logic        write_refused;

  assign merged = cpr_apb_pkg::merge_write(register_value, pwdata, pstrb);
  assign locked_open = !commit_busy && engine_idle;

  // log2 A + log2 C must stay within log2 P
  assign layout_with_run = 4'(antennas_log2_q) + 4'(channels_log2_q);
  assign layout_with_layout = 4'(merged[2:0]) + 4'(merged[10:8]);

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
          write_refused = !locked_open
                       || (merged[1:0] == SIZE_NONE)
                       || (layout_with_run > 4'(payload_log2(size_code_e'(merged[1:0]))));
        end
        REG_LAYOUT: begin
          write_refused = !locked_open || (layout_with_layout > 4'(payload_log2(size_q)));
        end
        REG_SHIFT:        write_refused = !locked_open;
        REG_CHANNEL_STEP: write_refused = !locked_open;
        REG_LAG:          write_refused = (merged[LAG_BITS-1:0] > LAG_MAX);
        REG_JUMP:         write_refused = (merged[JUMP_BITS-1:0] < JUMP_MIN);
        default:          write_refused = 1'b0;
      endcase
    end
  end

  assign register_write = access_phase && pwrite && !write_refused
                       && !is_command && !is_table_op && !is_counter;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      version_q       <= VERSION_RESET;
      size_q          <= SIZE_RESET;
      antennas_log2_q <= '0;
      channels_log2_q <= '0;
      shift_q         <= SHIFT_RESET;
      channel_step_q  <= '0;
      lag_q           <= LAG_RESET;
      jump_q          <= JUMP_RESET;
      idle_q          <= IDLE_RESET;
      input_stop_q    <= INPUT_STOP_RESET;
      commit_seq_q    <= '0;
      irq_enable_q    <= '0;
      table_index_q   <= '0;
      table_model_q   <= 1'b0;
    end else if (register_write) begin
      case (address)
        REG_RUN: begin
          size_q    <= size_code_e'(merged[1:0]);
          version_q <= merged[15:8];
        end
        REG_LAYOUT: begin
          antennas_log2_q <= merged[2:0];
          channels_log2_q <= merged[10:8];
        end
        REG_SHIFT:        shift_q <= merged[SHIFT_BITS-1:0];
        REG_CHANNEL_STEP: channel_step_q <= merged;
        REG_LAG:          lag_q <= merged[LAG_BITS-1:0];
        REG_JUMP:         jump_q <= merged[JUMP_BITS-1:0];
        REG_IDLE:         idle_q <= merged[IDLE_BITS-1:0];
        REG_INPUT_STOP:   input_stop_q <= merged[INPUT_STOP_BITS-1:0];
        REG_COMMIT_SEQ:   commit_seq_q <= merged;
        REG_IRQ_ENABLE:   irq_enable_q <= merged[CAUSES-1:0];
        REG_TABLE_INDEX: begin
          table_index_q <= merged[MAP_INDEX_BITS-1:0];
          table_model_q <= merged[TABLE_INDEX_MODEL_BIT];
        end
        default:          ;
      endcase
    end
  end

  assign cfg = '{
          version: version_q,
          size: size_q,
          antennas_log2: antennas_log2_q,
          channels_log2: channels_log2_q,
          shift: shift_q,
          channel_step: channel_step_q,
          lag: lag_q,
          jump: jump_q,
          idle: idle_q
      };

  assign input_stop_limit = input_stop_q;

  // ---------------------------------------------------------------------------
  // Commit command
  // ---------------------------------------------------------------------------
  // A command waits for the clear, then takes effect at its completing edge
  logic command_write;
  logic command_ready;
  logic command_commit;
  logic command_refused;
  logic command_late;

  assign command_write = access_phase && pwrite && is_command && full_strobe;
  assign command_ready = command_write && table_bus.cleared;
  assign command_commit = command_ready && pwdata[COMMAND_COMMIT_BIT];

  assign table_bus.command_valid = command_commit && !commit_closing;
  assign table_bus.command_rebase = pwdata[COMMAND_REBASE_BIT];
  assign table_bus.command_seq = commit_seq_q;

  assign command_refused = command_commit && (commit_closing || table_bus.command_refused);
  assign command_late = table_bus.command_valid && table_bus.command_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_refused_q <= 1'b0;
      last_late_q    <= 1'b0;
    end else if (command_commit) begin
      last_refused_q <= command_refused;
      if (!command_refused) begin
        last_late_q <= table_bus.command_late;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table access through the staging words
  // ---------------------------------------------------------------------------
  logic      table_op_write;
  table_op_e table_op;
  logic      table_op_shadow;
  logic      table_op_started_q;
  logic      table_op_closed;
  logic      table_op_voided;
  logic      table_read_done;

  assign table_op_write = access_phase && pwrite && is_table_op && full_strobe;
  assign table_op = table_op_e'(pwdata[1:0]);
  assign table_op_shadow = (table_op == TABLE_OP_WRITE) || (table_op == TABLE_OP_READ_SHADOW);

  // A shadow operation that meets the done pulse is refused here. One that
  // starts in that cycle never reaches the tables. One that started a cycle
  // earlier is already waiting in the tables, which take busy as clear by
  // now, so it is turned into operation 0 to complete it without effect.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_op_started_q <= 1'b0;
    end else begin
      table_op_started_q <= table_bus.access_valid && !table_bus.access_done;
    end
  end

  assign table_op_closed = table_op_write && commit_closing && table_op_shadow
                        && !table_op_started_q;
  assign table_op_voided = table_op_write && commit_closing && table_op_shadow
                        && table_op_started_q;
  assign table_read_done = table_op_write && table_bus.access_done && !table_bus.access_refused
                        && !table_op_voided
                        && ((table_op == TABLE_OP_READ_ACTIVE)
                         || (table_op == TABLE_OP_READ_SHADOW));

  assign table_bus.access_valid = table_op_write && !table_op_closed;
  assign table_bus.access_op = table_op_voided ? TABLE_OP_NONE : table_op;
  assign table_bus.access_model = table_model_q;
  assign table_bus.access_index = table_index_q;

  assign table_bus.access_write_map = '{
          valid: table_data_q[1][31],
          first_antenna: table_data_q[1][23:16],
          frequency: {table_data_q[1][7:0], table_data_q[0]}
      };

  assign table_bus.access_write_model = '{
          gain: table_data_q[0][GAIN_BITS-1:0],
          phase: table_data_q[1],
          reference_seq: table_data_q[2],
          rate: table_data_q[3],
          delay: {table_data_q[5][DELAY_BITS-33:0], table_data_q[4]}
      };

  logic [31:0] read_words[TABLE_DATA_WORDS];

  always_comb begin
    for (int word = 0; word < TABLE_DATA_WORDS; word++) begin
      read_words[word] = '0;
    end
    if (table_model_q) begin
      read_words[0][GAIN_BITS-1:0] = table_bus.access_read_model.gain;
      read_words[1] = table_bus.access_read_model.phase;
      read_words[2] = table_bus.access_read_model.reference_seq;
      read_words[3] = table_bus.access_read_model.rate;
      read_words[4] = table_bus.access_read_model.delay[31:0];
      read_words[5][DELAY_BITS-33:0] = table_bus.access_read_model.delay[DELAY_BITS-1:32];
    end else begin
      read_words[0] = table_bus.access_read_map.frequency[31:0];
      read_words[1][7:0] = table_bus.access_read_map.frequency[FREQUENCY_BITS-1:32];
      read_words[1][23:16] = table_bus.access_read_map.first_antenna;
      read_words[1][31] = table_bus.access_read_map.valid;
    end
  end

  for (genvar word = 0; word < TABLE_DATA_WORDS; word++) begin : g_table_data
    logic data_write;

    assign data_write = register_write && is_table_data && (data_index == DATA_INDEX_BITS'(word));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        table_data_q[word] <= '0;
      end else if (table_read_done) begin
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
        pready  = table_bus.cleared;
        pslverr = command_refused;
      end else if (table_op_closed) begin
        pready  = 1'b1;
        pslverr = 1'b1;
      end else if (table_op_write) begin
        pready  = table_bus.access_done;
        pslverr = table_bus.access_done && (table_bus.access_refused || table_op_voided);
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
  logic [STEP_BITS-1:0] step          [COUNTERS];
  logic                 counter_clear;

  always_comb begin
    step[COUNT_PACKETS_IN]  = STEP_BITS'(packet_in);
    step[COUNT_PACKETS_OUT] = STEP_BITS'(packet_out);
    step[COUNT_MALFORMED]   = STEP_BITS'(malformed);
    step[COUNT_SEQ_ERROR]   = STEP_BITS'(seq_error);
    step[COUNT_UNMAPPED]    = STEP_BITS'(unmapped);
    step[COUNT_STALE]       = STEP_BITS'(stale);
    step[COUNT_RANGE]       = STEP_BITS'(range_error);
    step[COUNT_SATURATED]   = saturated;
    step[COUNT_LATE_COMMIT] = STEP_BITS'(command_late);
    step[COUNT_REFUSED]     = STEP_BITS'(command_refused);
  end

  assign counter_clear = access_phase && pwrite && is_counter && full_strobe;

  cpr_fdw_ctrl_counters #(
      .STEP_BITS(STEP_BITS)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .clear_valid(counter_clear),
      .clear_index(counter_index),
      .count      (count)
  );

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic [CAUSES-1:0] irq_set;
  logic [CAUSES-1:0] irq_clear;
  logic [CAUSES-1:0] irq_status_next;
  logic [CAUSES-1:0] irq_enable_next;

  always_comb begin
    irq_set                    = '0;
    irq_set[CAUSE_COMMIT_DONE] = table_bus.commit_done;
    irq_set[CAUSE_REFUSED]     = command_refused;
    irq_set[CAUSE_LATE_COMMIT] = command_late;
    irq_set[CAUSE_MALFORMED]   = malformed;
    irq_set[CAUSE_SEQ_ERROR]   = seq_error;
    irq_set[CAUSE_UNMAPPED]    = unmapped;
    irq_set[CAUSE_STALE]       = stale;
    irq_set[CAUSE_RANGE]       = range_error;
    irq_set[CAUSE_SATURATION]  = (saturated != '0);
    irq_set[CAUSE_INPUT_STOP]  = input_stop;
  end

  assign irq_clear = (register_write && (address == REG_IRQ_STATUS))
                   ? pwdata[CAUSES-1:0] & clear_mask
                   : '0;

  // A cause set by an event stays set through a clear of the same cycle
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
