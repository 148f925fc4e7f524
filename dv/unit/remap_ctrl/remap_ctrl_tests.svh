// =============================================================================
// remap_ctrl_tests.svh : directed and random tests of remap and control
// =============================================================================

// ---------------------------------------------------------------------------
// Event drivers
// ---------------------------------------------------------------------------
// Drives one cycle of event pulses and adds them to the model
task automatic pulse_ingress(input ingress_events_t events[NUM_PORTS]);
  @(negedge clk);
  for (int port = 0; port < NUM_PORTS; port++) begin
    ingress_events[port] = events[port];
    model_add(CNT_MALFORMED, int'(events[port].malformed));
    model_add(CNT_UNROUTED, int'(events[port].unrouted));
    model_add(CNT_SEQ_ERROR, int'(events[port].seq_error));
    model_add(CNT_NO_SLOT, int'(events[port].no_slot));
    model_add(CNT_LATE, int'(events[port].late));
    model_add(CNT_DUPLICATE, int'(events[port].duplicate));
    if (events[port].malformed) model_irq[IRQ_MALFORMED] = 1'b1;
    if (events[port].seq_error) model_irq[IRQ_SEQ_ERROR] = 1'b1;
    if (events[port].no_slot) model_irq[IRQ_NO_SLOT] = 1'b1;
  end
  @(negedge clk);
  for (int port = 0; port < NUM_PORTS; port++) begin
    ingress_events[port] = '0;
  end
endtask

task automatic pulse_stream(input stream_events_t events);
  @(negedge clk);
  stream_events = events;
  model_add(CNT_LATE, int'(events.late));
  model_add(CNT_DUPLICATE, int'(events.duplicate));
  model_add(CNT_OVERRUN, int'(events.overrun));
  model_add(CNT_FLUSHES, int'(events.flush_done));
  if (events.overrun) model_irq[IRQ_OVERRUN] = 1'b1;
  @(negedge clk);
  stream_events = '0;
endtask

task automatic pulse_egress(input int port, input logic fill_sent, input logic discarded);
  @(negedge clk);
  egress_events[port].fill_sent = fill_sent;
  egress_events[port].discarded = discarded;
  model_add(CNT_FILLS, int'(fill_sent));
  model_add(CNT_DISCARDED, int'(discarded));
  @(negedge clk);
  egress_events[port].fill_sent = 1'b0;
  egress_events[port].discarded = 1'b0;
endtask

task automatic check_counters(input string when);
  for (int counter = 0; counter < COUNTERS; counter++) begin
    expect_read(REG_COUNTER_BASE + 14'(4 * counter), model_counts[counter], $sformatf(
                "COUNTER %0d %s", counter, when));
  end
endtask

task automatic check_irq_status(input string when);
  expect_read(REG_IRQ_STATUS, {24'd0, model_irq}, $sformatf("IRQ_STATUS %s", when));
endtask

task automatic clear_all_irq();
  logic error;
  apb_write(REG_IRQ_STATUS, 32'hFF, error);
  check(!error, "IRQ_STATUS clear refused");
  model_irq = '0;
endtask

task automatic clear_all_counters();
  logic error;
  for (int counter = 0; counter < COUNTERS; counter++) begin
    apb_write(REG_COUNTER_BASE + 14'(4 * counter), 32'h0, error);
    model_counts[counter] = '0;
  end
endtask

// Builds a reset with an APB transfer whose setup and first access cycles
// fall in reset and which continues into the first cycle after reset.
task automatic reset_with_access(input logic write, input logic [APB_ADDR_BITS-1:0] address,
                                 input logic [31:0] data, input logic lookup_too,
                                 output logic [31:0] rdata, output logic error, output int waits);
  @(negedge clk);
  rst_n = 1'b0;
  drive_idle();
  repeat (2) @(negedge clk);
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = write;
  paddr   = address;
  pwdata  = data;
  pstrb   = 4'hF;
  @(negedge clk);
  penable = 1'b1;
  req_valid[0] = lookup_too;
  req_index[0] = 10'd0;
  req_seq[0] = 32'd7;
  #1;
  check(pready === 1'b0, "PREADY high in reset");
  check(irq === 1'b0, "irq high in reset");
  check(req_ready === '0, "lookup accepted in reset");
  @(negedge clk);
  rst_n           = 1'b1;
  reset_end_cycle = cycle;
  model_reset();
  waits = 0;
  #1;
  while (pready !== 1'b1 && waits < APB_WAIT_LIMIT) begin
    if (req_ready[0] === 1'b1) begin
      @(negedge clk);
      req_valid[0] = 1'b0;
      #1;
    end else begin
      @(negedge clk);
      #1;
    end
    waits++;
  end
  rdata = prdata;
  error = pslverr;
  if (req_valid[0] && req_ready[0]) begin
    @(negedge clk);
    req_valid[0] = 1'b0;
  end else begin
    @(negedge clk);
  end
  psel    = 1'b0;
  penable = 1'b0;
  pwrite  = 1'b0;
endtask

// ---------------------------------------------------------------------------
// Reset and clear
// ---------------------------------------------------------------------------
task automatic test_reset_register_access();
  logic [31:0] data;
  logic        error;
  int          waits;
  begin_test("register access in the first cycle after reset");
  reset_with_access(1'b0, REG_ID, '0, 1'b1, data, error, waits);
  check(waits == 0, $sformatf("register read waited %0d cycles", waits));
  check(!error && data === RESET_ID, $sformatf("ID read 0x%08h err %0b", data, error));
  repeat (6) @(negedge clk);
  check(lookups_checked > 0 && last_response[0].result == LOOKUP_UNROUTED,
        "lookup in the first cycle after reset was not answered unrouted");
  expect_read(REG_STATUS, 32'h0000_0020, "STATUS during the clear");
  wait_clear();
  expect_read(REG_STATUS, 32'h0, "STATUS after the clear");
  end_test();
endtask

task automatic test_reset_table_access();
  logic [31:0] data;
  logic        error;
  int          waits;
  begin_test("table access in the first cycle after reset waits for the clear");
  reset_with_access(1'b1, REG_SHADOW_BASE + 14'(4 * 77), entry_word(1, 3, 1, 16'hBEEF), 1'b0, data,
                    error, waits);
  check(waits >= CLEAR_CYCLES, $sformatf("table write waited only %0d cycles", waits));
  check(waits < CLEAR_CYCLES + 16, $sformatf("table write waited %0d cycles", waits));
  check(!error, "table write after the clear refused");
  model_shadow[77] = entry_word(1, 3, 1, 16'hBEEF);
  table_check(77, 1'b0);
  table_check(77, 1'b1);
  for (int trial = 0; trial < 16; trial++) begin
    int index;
    index = $urandom_range(TABLE_ENTRIES - 1);
    table_check(index, 1'b0);
    table_check(index, 1'b1);
  end
  end_test();

  begin_test("table read in the first cycle after reset returns zero");
  reset_with_access(1'b0, REG_ACTIVE_BASE + 14'(4 * 1023), '0, 1'b0, data, error, waits);
  check(waits >= CLEAR_CYCLES, $sformatf("table read waited only %0d cycles", waits));
  check(!error && data === '0, $sformatf("table read 0x%08h err %0b", data, error));
  end_test();

  begin_test("commit during the clear is refused");
  apply_reset();
  commit_command(32'd5, error);
  check(arm_count == 0, "commit armed during the clear");
  check_counters("after a refused commit");
  wait_clear();
  end_test();
endtask

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------
task automatic test_reset_values();
  begin_test("register reset values");
  apply_reset();
  wait_clear();
  expect_read(REG_ID, RESET_ID, "ID");
  expect_read(REG_RUN, RESET_RUN, "RUN");
  expect_read(REG_TICK, RESET_TICK, "TICK");
  expect_read(REG_LAG, RESET_LAG, "LAG");
  expect_read(REG_TIMEOUT, RESET_TIMEOUT, "TIMEOUT");
  expect_read(REG_JUMP, RESET_JUMP, "JUMP");
  expect_read(REG_ADMIT, RESET_ADMIT, "ADMIT");
  expect_read(REG_STREAM_CAP, RESET_STREAMCAP, "STREAM_CAP");
  expect_read(REG_OUTPUT_CAP, RESET_OUTCAP, "OUTPUT_CAP");
  expect_read(REG_STALL_LIMIT, RESET_STALL, "STALL_LIMIT");
  expect_read(REG_OUTPUT_EN, RESET_OUTEN, "OUTPUT_EN");
  expect_read(REG_BOUNDARY, '0, "BOUNDARY");
  expect_read(REG_COMMAND, '0, "COMMAND");
  expect_read(REG_STATUS, '0, "STATUS");
  expect_read(REG_STATION_SEQ, '0, "STATION_SEQ");
  expect_read(REG_ARMED_BOUNDARY, '0, "ARMED_BOUNDARY");
  expect_read(REG_IRQ_STATUS, '0, "IRQ_STATUS");
  expect_read(REG_IRQ_ENABLE, '0, "IRQ_ENABLE");
  expect_read(REG_OUTPUT_STALL, '0, "OUTPUT_STALL");
  check_counters("after reset");
  check(
      cfg.size_code == SIZE_1024 && cfg.version == 8'h01 && cfg.tick_prescaler == 16'd64
        && cfg.due_lag == 5'd4 && cfg.timeout == 10'd100 && cfg.jump_limit == 5'd4
        && cfg.admission_bound == 16'd1024 && cfg.stream_cap == 9'd16
        && cfg.output_cap == 9'd96 && cfg.stall_limit == 20'd4096
        && cfg.output_enable == 4'hF,
      "configuration outputs differ from reset values");
  check(irq === 1'b0, "irq after reset");
  end_test();
endtask

typedef struct {
  logic [APB_ADDR_BITS-1:0] address;
  logic [31:0]              mask;
  string                    name;
} register_t;

task automatic test_register_readback();
  register_t registers[12];
  begin_test("register write and read back");
  registers[0]  = '{REG_RUN, 32'h0000_FF03, "RUN"};
  registers[1]  = '{REG_TICK, 32'h0000_FFFF, "TICK"};
  registers[2]  = '{REG_LAG, 32'h0000_001F, "LAG"};
  registers[3]  = '{REG_TIMEOUT, 32'h0000_03FF, "TIMEOUT"};
  registers[4]  = '{REG_JUMP, 32'h0000_001F, "JUMP"};
  registers[5]  = '{REG_ADMIT, 32'h0000_FFFF, "ADMIT"};
  registers[6]  = '{REG_STREAM_CAP, 32'h0000_01FF, "STREAM_CAP"};
  registers[7]  = '{REG_OUTPUT_CAP, 32'h0000_01FF, "OUTPUT_CAP"};
  registers[8]  = '{REG_STALL_LIMIT, 32'h000F_FFFF, "STALL_LIMIT"};
  registers[9]  = '{REG_OUTPUT_EN, 32'h0000_000F, "OUTPUT_EN"};
  registers[10] = '{REG_BOUNDARY, 32'hFFFF_FFFF, "BOUNDARY"};
  registers[11] = '{REG_IRQ_ENABLE, 32'h0000_00FF, "IRQ_ENABLE"};
  for (int trial = 0; trial < 8; trial++) begin
    for (int number = 0; number < 12; number++) begin
      logic [31:0] value;
      value = $urandom();
      case (registers[number].address)
        REG_RUN:        value[1:0] = 2'($urandom_range(2));
        REG_TICK:       value[15:0] = 16'($urandom_range(65535, 2));
        REG_LAG:        value[4:0] = 5'($urandom_range(16, model_jump));
        REG_TIMEOUT:    value[9:0] = 10'($urandom_range(1000, 1));
        REG_JUMP:       value[4:0] = 5'($urandom_range(model_lag, 1));
        REG_ADMIT:      value[15:0] = 16'($urandom_range(65535, LOWEST_ADMIT));
        REG_STREAM_CAP: value[8:0] = 9'($urandom_range(256, 1));
        REG_OUTPUT_CAP: value[8:0] = 9'($urandom_range(256, 1));
        default:        ;
      endcase
      expect_write(registers[number].address, value, 1'b0, registers[number].name);
      expect_read(registers[number].address, value & registers[number].mask,
                  registers[number].name);
      if (registers[number].address == REG_LAG) model_lag = int'(value[4:0]);
      if (registers[number].address == REG_JUMP) model_jump = int'(value[4:0]);
      if (registers[number].address == REG_IRQ_ENABLE) begin
        check(irq === 1'b0, "irq with no cause set");
      end
      case (registers[number].address)
        REG_RUN:
        check(cfg.size_code == size_code_e'(value[1:0]) && cfg.version == value[15:8],
              "cfg RUN fields");
        REG_TICK: check(cfg.tick_prescaler == value[15:0], "cfg tick_prescaler");
        REG_LAG: check(cfg.due_lag == value[4:0], "cfg due_lag");
        REG_TIMEOUT: check(cfg.timeout == value[9:0], "cfg timeout");
        REG_JUMP: check(cfg.jump_limit == value[4:0], "cfg jump_limit");
        REG_ADMIT: check(cfg.admission_bound == value[15:0], "cfg admission_bound");
        REG_STREAM_CAP: check(cfg.stream_cap == value[8:0], "cfg stream_cap");
        REG_OUTPUT_CAP: check(cfg.output_cap == value[8:0], "cfg output_cap");
        REG_STALL_LIMIT: check(cfg.stall_limit == value[19:0], "cfg stall_limit");
        REG_OUTPUT_EN: check(cfg.output_enable == value[3:0], "cfg output_enable");
        default: ;
      endcase
    end
  end
  end_test();
endtask

task automatic test_range_checks();
  begin_test("register range checks");
  apply_reset();
  wait_clear();
  expect_write(REG_RUN, 32'h0000_0503, 1'b1, "RUN size code 3");
  expect_read(REG_RUN, RESET_RUN, "RUN after refusal");
  expect_write(REG_RUN, 32'h0000_0700, 1'b0, "RUN size code 0");
  expect_read(REG_RUN, 32'h0000_0700, "RUN");
  expect_write(REG_TICK, 32'h0001_0000, 1'b1, "TICK 0 in the field");
  expect_read(REG_TICK, RESET_TICK, "TICK after refusal");
  expect_write(REG_TICK, 32'h1, 1'b1, "TICK 1");
  expect_read(REG_TICK, RESET_TICK, "TICK after refusal of 1");
  expect_write(REG_TICK, 32'h2, 1'b0, "TICK 2");
  expect_write(REG_LAG, 32'd0, 1'b1, "LAG 0");
  expect_write(REG_LAG, 32'd17, 1'b1, "LAG 17");
  expect_write(REG_LAG, 32'd31, 1'b1, "LAG 31");
  expect_write(REG_LAG, 32'd3, 1'b1, "LAG below J");
  expect_read(REG_LAG, RESET_LAG, "LAG after refusals");
  expect_write(REG_LAG, 32'd16, 1'b0, "LAG 16");
  expect_write(REG_TIMEOUT, 32'd0, 1'b1, "TIMEOUT 0");
  expect_write(REG_TIMEOUT, 32'd1001, 1'b1, "TIMEOUT 1001");
  expect_write(REG_TIMEOUT, 32'd1023, 1'b1, "TIMEOUT 1023");
  expect_read(REG_TIMEOUT, RESET_TIMEOUT, "TIMEOUT after refusals");
  expect_write(REG_TIMEOUT, 32'd1000, 1'b0, "TIMEOUT 1000");
  expect_write(REG_TIMEOUT, 32'd1, 1'b0, "TIMEOUT 1");
  expect_write(REG_JUMP, 32'd0, 1'b1, "JUMP 0");
  expect_write(REG_JUMP, 32'd17, 1'b1, "JUMP 17");
  expect_write(REG_JUMP, 32'd16, 1'b0, "JUMP 16 with L 16");
  expect_write(REG_LAG, 32'd15, 1'b1, "LAG 15 below J 16");
  expect_write(REG_STREAM_CAP, 32'd0, 1'b1, "STREAM_CAP 0");
  expect_write(REG_STREAM_CAP, 32'd257, 1'b1, "STREAM_CAP 257");
  expect_write(REG_STREAM_CAP, 32'd511, 1'b1, "STREAM_CAP 511");
  expect_write(REG_STREAM_CAP, 32'd256, 1'b0, "STREAM_CAP 256");
  expect_write(REG_STREAM_CAP, 32'd1, 1'b0, "STREAM_CAP 1");
  expect_write(REG_OUTPUT_CAP, 32'd0, 1'b1, "OUTPUT_CAP 0");
  expect_write(REG_OUTPUT_CAP, 32'd257, 1'b1, "OUTPUT_CAP 257");
  expect_write(REG_OUTPUT_CAP, 32'd256, 1'b0, "OUTPUT_CAP 256");
  expect_read(REG_OUTPUT_CAP, 32'd256, "OUTPUT_CAP");
  expect_write(REG_ADMIT, 32'd0, 1'b1, "ADMIT 0");
  expect_write(REG_ADMIT, 32'd63, 1'b1, "ADMIT 63");
  expect_read(REG_ADMIT, RESET_ADMIT, "ADMIT after refusals");
  check(cfg.admission_bound == 16'(RESET_ADMIT), "admission bound changed by a refused write");
  expect_write(REG_ADMIT, 32'd64, 1'b0, "ADMIT 64");
  expect_read(REG_ADMIT, 32'd64, "ADMIT");
  expect_write(REG_ADMIT, 32'd65535, 1'b0, "ADMIT 65535");
  expect_read(REG_ADMIT, 32'd65535, "ADMIT");
  check(cfg.admission_bound == 16'd65535, "admission bound after a write of 65535");
  expect_write(REG_STALL_LIMIT, 32'h0, 1'b0, "STALL_LIMIT 0");
  expect_write(REG_OUTPUT_EN, 32'hFFFF_FFF0, 1'b0, "OUTPUT_EN 0");
  expect_read(REG_OUTPUT_EN, 32'h0, "OUTPUT_EN");
  end_test();
endtask

task automatic test_jump_and_lag();
  begin_test("J above L and L below J refused");
  apply_reset();
  wait_clear();
  expect_write(REG_JUMP, 32'd5, 1'b1, "JUMP 5 with L 4");
  expect_read(REG_JUMP, 32'd4, "JUMP after refusal");
  check(cfg.jump_limit == 5'd4, "jump limit changed by a refused write");
  expect_write(REG_LAG, 32'd8, 1'b0, "LAG 8");
  expect_write(REG_JUMP, 32'd8, 1'b0, "JUMP 8 with L 8");
  expect_write(REG_JUMP, 32'd9, 1'b1, "JUMP 9 with L 8");
  expect_write(REG_LAG, 32'd7, 1'b1, "LAG 7 with J 8");
  expect_read(REG_LAG, 32'd8, "LAG after refusal");
  expect_write(REG_JUMP, 32'd1, 1'b0, "JUMP 1");
  expect_write(REG_LAG, 32'd1, 1'b0, "LAG 1 with J 1");
  expect_write(REG_JUMP, 32'd2, 1'b1, "JUMP 2 with L 1");
  end_test();
endtask

task automatic test_strobes();
  logic [31:0] data;
  logic        error;
  int          waits;
  logic [31:0] merged;
  logic [31:0] mask;
  begin_test("byte strobes");
  apply_reset();
  wait_clear();
  apb(1'b1, REG_TIMEOUT, 32'h0000_0205, 4'b0010, data, error, waits);
  check(!error, "TIMEOUT strobe 0010 refused");
  expect_read(REG_TIMEOUT, 32'd612, "TIMEOUT after a strobe 0010 write");
  apb(1'b1, REG_TIMEOUT, 32'h0000_03FF, 4'b0001, data, error, waits);
  check(!error, "TIMEOUT strobe 0001 refused");
  expect_read(REG_TIMEOUT, 32'h0000_02FF, "TIMEOUT after a strobe 0001 write");
  apb(1'b1, REG_TIMEOUT, 32'h0000_0300, 4'b0010, data, error, waits);
  check(error, "TIMEOUT merged to 1023 accepted");
  expect_read(REG_TIMEOUT, 32'h0000_02FF, "TIMEOUT after a refused merge");
  apb(1'b1, REG_TIMEOUT, 32'h0000_0000, 4'b0000, data, error, waits);
  check(!error, "TIMEOUT strobe 0000 refused");
  expect_read(REG_TIMEOUT, 32'h0000_02FF, "TIMEOUT after a strobe 0000 write");
  expect_write(REG_BOUNDARY, 32'h1122_3344, 1'b0, "BOUNDARY");
  for (int trial = 0; trial < 16; trial++) begin
    logic [ 3:0] strobe;
    logic [31:0] value;
    logic [31:0] previous;
    strobe = 4'($urandom());
    value  = $urandom();
    apb_read(REG_BOUNDARY, previous, error);
    mask   = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    merged = (previous & ~mask) | (value & mask);
    apb(1'b1, REG_BOUNDARY, value, strobe, data, error, waits);
    check(!error, "BOUNDARY partial write refused");
    expect_read(REG_BOUNDARY, merged, $sformatf("BOUNDARY after strobe %04b", strobe));
  end
  apb(1'b1, REG_SHADOW_BASE + 14'(4 * 9), entry_word(1, 1, 1, 1), 4'b0111, data, error, waits);
  check(error, "table write with partial strobes accepted");
  table_check(9, 1'b0);
  apb(1'b1, REG_COMMAND, 32'h1, 4'b0001, data, error, waits);
  check(error, "commit command with partial strobes accepted");
  repeat (8) @(negedge clk);
  check(arm_count == 0, "partial-strobe commit armed");
  end_test();
endtask

task automatic test_unmapped();
  logic [APB_ADDR_BITS-1:0] holes          [12];
  logic [APB_ADDR_BITS-1:0] read_only      [ 5];
  logic [             31:0] data;
  logic                     error;
  int                       flushes_before;
  begin_test("unmapped and read-only addresses");
  holes = '{
      14'h02C,
      14'h038,
      14'h03C,
      14'h04C,
      14'h05C,
      14'h060,
      14'h07C,
      14'h0B0,
      14'h0FC,
      14'h0FFC,
      14'h3000,
      14'h3FFC
  };
  read_only = '{REG_ID, REG_STATUS, REG_STATION_SEQ, REG_ARMED_BOUNDARY, REG_OUTPUT_STALL};
  foreach (holes[number]) begin
    apb_read(holes[number], data, error);
    check(error && data === '0, $sformatf(
          "read of 0x%04h: 0x%08h err %0b", holes[number], data, error));
    expect_write(holes[number], 32'hFFFF_FFFF, 1'b1, $sformatf("0x%04h", holes[number]));
  end
  foreach (read_only[number]) begin
    expect_write(read_only[number], 32'hFFFF_FFFF, 1'b1, $sformatf(
                 "read-only 0x%04h", read_only[number]));
  end
  expect_read(REG_ID, RESET_ID, "ID after a write");
  expect_write(REG_ACTIVE_BASE + 14'(4 * 12), entry_word(1, 1, 1, 1), 1'b1, "active entry");
  table_check(12, 1'b1);
  flushes_before = flush_commands;
  expect_write(REG_COMMAND, 32'h0000_0503, 1'b1, "COMMAND with both bits");
  expect_write(REG_COMMAND, 32'h0, 1'b0, "COMMAND with no bit");
  repeat (8) @(negedge clk);
  check(flush_commands == flushes_before && arm_count == 0, "a malformed command was issued");
  expect_read(REG_COMMAND, '0, "COMMAND");
  check_counters("after malformed commands");
  end_test();
endtask

// ---------------------------------------------------------------------------
// Table
// ---------------------------------------------------------------------------
task automatic test_table_access();
  int indices[$];
  begin_test("shadow writes and reads");
  apply_reset();
  wait_clear();
  for (int stream = 0; stream < 48; stream++) begin
    int index;
    do begin
      index = $urandom_range(TABLE_ENTRIES - 1);
    end while (index inside {indices});
    indices.push_back(index);
    table_write(index, ($urandom() & ~32'h3F00_0000) | 32'h8000_0000 | (32'(stream) << 24));
  end
  for (int trial = 0; trial < 16; trial++) begin
    table_write($urandom_range(TABLE_ENTRIES - 1), $urandom() & 32'h7FFF_FFFF);
  end
  foreach (indices[number]) begin
    table_check(indices[number], 1'b0);
    table_check(indices[number], 1'b1);
  end
  expect_read(REG_STATUS, '0, "STATUS with entries in the shadow only");
  check_routes("with entries in the shadow only");
  end_test();
endtask

task automatic test_duplicate_mapping();
  begin_test("duplicate stream mapping refused");
  apply_reset();
  wait_clear();
  table_write(10, entry_word(1, 7, 0, 16'h0101));
  table_write(20, entry_word(1, 7, 1, 16'h0202));
  table_check(20, 1'b0);
  table_write(10, entry_word(1, 7, 2, 16'h0303));
  table_write(10, entry_word(1, 8, 2, 16'h0404));
  table_write(20, entry_word(1, 7, 1, 16'h0505));
  table_write(40, entry_word(0, 8, 3, 16'h0606));
  table_write(30, entry_word(1, 8, 3, 16'h0707));
  table_write(20, entry_word(0, 7, 1, 16'h0808));
  table_write(30, entry_word(1, 7, 3, 16'h0909));
  for (int index = 0; index < 48; index += 10) begin
    table_check(index, 1'b0);
  end
  check(model_shadow[20] == (entry_word(0, 7, 1, 16'h0808
        ) & ENTRY_BITS) && model_shadow[30] == entry_word(1, 7, 3, 16'h0909
        ) && model_shadow[10] == entry_word(1, 8, 2, 16'h0404),
        "write rules in the model differ from the case");
  for (int trial = 0; trial < 200; trial++) begin
    table_write($urandom_range(63), entry_word(
                $urandom_range(1), $urandom_range(7), $urandom_range(3), $urandom()));
  end
  for (int index = 0; index < 64; index++) begin
    table_check(index, 1'b0);
  end
  check_routes("after random writes");
  end_test();
endtask

// ---------------------------------------------------------------------------
// Commits and lookups
// ---------------------------------------------------------------------------
task automatic write_streams(input int count, input int first_index, input int stride);
  for (int stream = 0; stream < count; stream++) begin
    table_write((first_index + stream * stride) % TABLE_ENTRIES, entry_word(
                1, stream, stream % NUM_PORTS, 16'h1000 + stream));
  end
endtask

task automatic test_first_commit();
  logic error;
  seq_t boundary;
  begin_test("first commit re-bases an unset G, arms and retires");
  apply_reset();
  wait_clear();
  write_streams(8, 5, 3);
  lookup(0, 5, 32'd123);
  check(last_response[0].result == LOOKUP_UNROUTED, "lookup before any commit routed");
  expect_read(REG_STATION_SEQ, '0, "STATION_SEQ before any commit");
  boundary     = 32'hFFFF_FFFE;
  retire_allow = 1'b0;
  commit_command(boundary, error);
  check(arm_count == 1, "first commit did not arm");
  expect_read(REG_STATUS, 32'h0000_0011, "STATUS while armed");
  expect_read(REG_ARMED_BOUNDARY, boundary, "ARMED_BOUNDARY");
  expect_read(REG_STATION_SEQ, boundary - 1, "STATION_SEQ after the re-base");
  check(route_bus.armed === 1'b1 && route_bus.epoch === 16'd0, "route side not armed at E");
  repeat (40) @(negedge clk);
  check(retire_count == 0, "retired before retire_ready");
  lookup(1, 5, boundary);
  check(last_response[1].result == LOOKUP_ROUTED && last_response[1].use_shadow,
        "lookup at B not routed by the shadow");
  lookup(2, 8, boundary - 1);
  check(last_response[2].result == LOOKUP_UNROUTED, "lookup below B not routed by the active");
  lookup(3, 8, 32'd1);
  check(last_response[3].result == LOOKUP_ROUTED && last_response[3].use_shadow,
        "lookup across the wrap not routed by the shadow");
  retire_allow = 1'b1;
  wait_commit_done();
  check(retire_count == 1 && retire_cycle - arm_cycle >= 2, "retire too soon after arm");
  expect_read(REG_STATUS, 32'h0001_0050, "STATUS after the commit");
  expect_read(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after the commit");
  for (int index = 0; index < 32; index++) begin
    table_check(index, 1'b1);
    table_check(index, 1'b0);
  end
  lookup(0, 11, 32'd3);
  check(
      last_response[0].result == LOOKUP_ROUTED && last_response[0].stream == 2
        && last_response[0].port == 2,
      "lookup after retire");
  end_test();
endtask

task automatic lookup_burst(input int count, input seq_t base, input int spread);
  for (int port = 0; port < NUM_PORTS; port++) begin
    automatic int requester = port;
    fork
      for (int number = 0; number < count; number++) begin
        lookup(requester, $urandom_range(TABLE_ENTRIES - 1) % 64, base + $urandom_range(spread));
      end
    join_none
  end
  wait fork;
endtask

task automatic test_lookups();
  int previous;
  begin_test("lookups from four inputs");
  apply_reset();
  wait_clear();
  write_streams(64, 0, 1);
  for (int index = 0; index < 64; index += 5) begin
    table_write(index, '0);
  end
  commit_and_retire(32'd500);
  previous = lookups_checked;
  lookup_burst(50, 32'd499, 3);
  check(lookups_checked - previous == 4 * 50, "lookups lost");
  ne_active[3]  = 1'b1;
  ne[3]         = 32'd600;
  held_valid[4] = 1'b1;
  held_seq[4]   = 32'd503;
  lookup(0, 3, 32'd501);
  check(last_response[0].result == LOOKUP_LATE, "late stream head not answered late");
  lookup(1, 4, 32'd503);
  check(last_response[1].result == LOOKUP_DUPLICATE, "held position not answered duplicate");
  lookup(2, 4, 32'd502);
  check(last_response[2].result == LOOKUP_ROUTED, "free position not routed");
  lookup(3, 3, 32'd900);
  check(last_response[3].result == LOOKUP_SEQ_ERROR, "jump past J not a sequence error");
  lookup(3, 5, 32'd901);
  check(last_response[3].result == LOOKUP_UNROUTED, "unrouted before sequence error");
  lookup_burst(30, 32'd495, 12);
  ne_active  = '0;
  held_valid = '0;
  check(lookup_latency_max == 3 && lookup_latency_min == 3, $sformatf(
        "lookup latency %0d..%0d", lookup_latency_min, lookup_latency_max));
  end_test();
endtask

task automatic test_late_commit();
  logic error;
  begin_test("late commit");
  apply_reset();
  wait_clear();
  write_streams(4, 100, 7);
  commit_and_retire(32'd1000);
  clear_all_irq();
  lookup(0, 100, 32'd1003);
  lookup(1, 107, 32'd1005);
  expect_read(REG_STATION_SEQ, 32'd1005, "STATION_SEQ");
  commit_and_retire(32'd1002);
  check(route_bus.boundary == 32'd1006, "late commit boundary");
  expect_read(REG_ARMED_BOUNDARY, 32'd1006, "ARMED_BOUNDARY after a late commit");
  commit_and_retire(32'd1005);
  expect_read(REG_ARMED_BOUNDARY, 32'd1006, "ARMED_BOUNDARY with N equal to G");
  commit_and_retire(32'd1006);
  expect_read(REG_ARMED_BOUNDARY, 32'd1006, "ARMED_BOUNDARY with N one past G");
  check_counters("after late commits");
  check_irq_status("after late commits");
  check(model_counts[CNT_LATE_COMMITS] == 2, "case does not hold two late commits");
  expect_read(REG_STATUS, 32'h0004_0050, "STATUS after four commits");
  end_test();
endtask

task automatic test_rebase_detached();
  begin_test("re-base when no stream is attached");
  apply_reset();
  wait_clear();
  write_streams(3, 200, 1);
  commit_and_retire(32'd5000);
  lookup(0, 200, 32'd5002);
  expect_read(REG_STATION_SEQ, 32'd5002, "STATION_SEQ");
  for (int stream = 0; stream < 3; stream++) begin
    table_write(200 + stream, '0);
  end
  commit_and_retire(32'd10);
  expect_read(REG_ARMED_BOUNDARY, 32'd5003, "ARMED_BOUNDARY of the detaching commit");
  expect_read(REG_STATUS, 32'h0002_0010, "STATUS with nothing attached");
  write_streams(2, 300, 1);
  commit_and_retire(32'd10);
  check(route_bus.g == 32'd9, "G did not move back at the re-base");
  expect_read(REG_STATION_SEQ, 32'd9, "STATION_SEQ after the re-base");
  expect_read(REG_ARMED_BOUNDARY, 32'd10, "ARMED_BOUNDARY after the re-base");
  lookup(2, 300, 32'd10);
  check(last_response[2].result == LOOKUP_ROUTED, "lookup at the new boundary");
  end_test();
endtask

task automatic full_table_check();
  for (int index = 0; index < TABLE_ENTRIES; index++) begin
    table_check(index, 1'b0);
    table_check(index, 1'b1);
  end
endtask

// Route records of both copies, derived from the model tables
task automatic check_routes(input string when);
  logic any_attached;
  any_attached = 1'b0;
  for (int stream = 0; stream < NUM_STREAMS; stream++) begin
    for (int copy = 0; copy < 2; copy++) begin
      route_t want;
      route_t seen;
      want = '0;
      for (int index = 0; index < TABLE_ENTRIES; index++) begin
        logic [31:0] word;
        word = (copy == 0) ? model_active[index] : model_shadow[index];
        if (word[31] && int'(word[29:24]) == stream) begin
          want = '{
              attached: 1'b1,
              source: index[9:6],
              group: index[5:0],
              port: word[17:16],
              dest: word[15:0]
          };
        end
      end
      seen = (copy == 0) ? route_bus.active_route[stream] : route_bus.shadow_route[stream];
      if (copy == 0 && want.attached) any_attached = 1'b1;
      check(seen.attached === want.attached && (!want.attached || seen === want), $sformatf(
            "%s route of stream %0d %s", (copy == 0) ? "active" : "shadow", stream, when));
    end
  end
  check(table_bus.any_attached === any_attached, $sformatf("attached status %s", when));
endtask

task automatic test_copy_back();
  int indices[$];
  begin_test("dirty entries copied back after retire");
  apply_reset();
  wait_clear();
  for (int index = 0; index < TABLE_ENTRIES; index += 97) begin
    table_write(index, entry_word(1, index % 64, index % 4, index));
  end
  commit_and_retire(32'd77);
  full_table_check();
  for (int round = 0; round < 3; round++) begin
    for (int trial = 0; trial < 40; trial++) begin
      table_write($urandom_range(TABLE_ENTRIES - 1), entry_word(
                  $urandom_range(1), $urandom_range(63), $urandom_range(3), $urandom()));
    end
    fork
      commit_and_retire(model_g + 32'd1 + 32'(round));
      lookup_burst(40, model_g, 3);
    join
    check_routes($sformatf("after commit round %0d", round));
    full_table_check();
  end
  commit_and_retire(32'd200);
  full_table_check();
  end_test();
endtask

task automatic test_refused_during_commit();
  logic        error;
  logic [31:0] data;
  int          start;
  begin_test("table write and commit refused during a commit");
  apply_reset();
  wait_clear();
  write_streams(4, 0, 1);
  commit_and_retire(32'd50);
  for (int index = 0; index < 300; index++) begin
    table_write(index + 100, entry_word(index < 64, index % 64, 1, index));
  end
  clear_all_irq();
  retire_allow = 1'b0;
  commit_command(32'd60, error);
  table_write(1, entry_word(1, 1, 3, 16'h7777));
  table_check(1, 1'b0);
  commit_command(32'd70, error);
  check(error, "commit while armed accepted");
  expect_read(REG_STATUS, 32'h0001_0051, "STATUS while armed");
  expect_read(REG_ARMED_BOUNDARY, 32'd60, "ARMED_BOUNDARY of the armed commit");
  start = retire_count;
  retire_allow = 1'b1;
  wait (retire_count == start + 1);
  table_write(2, entry_word(1, 2, 3, 16'h8888));
  apb_read(REG_STATUS, data, error);
  check(data[STATUS_COPYING_BIT] === 1'b1, "copy-back not running");
  table_check(150, 1'b0);
  commit_command(32'd80, error);
  check(error, "commit while copying accepted");
  wait_commit_done();
  check_counters("after refused commands");
  check_irq_status("after refused commands");
  full_table_check();
  table_write(1, entry_word(1, 1, 3, 16'h7777));
  table_check(1, 1'b0);
  end_test();
endtask

task automatic test_locked_registers();
  logic error;
  begin_test("locked registers refused while a stream is attached");
  apply_reset();
  wait_clear();
  write_streams(1, 0, 1);
  retire_allow = 1'b0;
  commit_command(32'd10, error);
  expect_write(REG_RUN, 32'h0000_0101, 1'b1, "RUN while armed");
  expect_write(REG_TICK, 32'd32, 1'b1, "TICK while armed");
  expect_write(REG_LAG, 32'd5, 1'b1, "LAG while armed");
  expect_write(REG_TIMEOUT, 32'd5, 1'b0, "TIMEOUT while armed");
  retire_allow = 1'b1;
  wait_commit_done();
  expect_write(REG_RUN, 32'h0000_0101, 1'b1, "RUN while attached");
  expect_write(REG_TICK, 32'd32, 1'b1, "TICK while attached");
  expect_write(REG_LAG, 32'd5, 1'b1, "LAG while attached");
  expect_read(REG_RUN, RESET_RUN, "RUN");
  expect_read(REG_TICK, RESET_TICK, "TICK");
  expect_read(REG_LAG, RESET_LAG, "LAG");
  expect_write(REG_JUMP, 32'd2, 1'b0, "JUMP while attached");
  expect_write(REG_STREAM_CAP, 32'd20, 1'b0, "STREAM_CAP while attached");
  table_write(0, '0);
  commit_and_retire(32'd11);
  expect_write(REG_RUN, 32'h0000_0101, 1'b0, "RUN with nothing attached");
  expect_write(REG_TICK, 32'd32, 1'b0, "TICK with nothing attached");
  expect_write(REG_LAG, 32'd5, 1'b0, "LAG with nothing attached");
  expect_read(REG_RUN, 32'h0000_0101, "RUN");
  expect_read(REG_TICK, 32'd32, "TICK");
  expect_read(REG_LAG, 32'd5, "LAG");
  end_test();
endtask

// ---------------------------------------------------------------------------
// Station sequence
// ---------------------------------------------------------------------------
task automatic test_resync();
  begin_test("G resync after a pause longer than J");
  apply_reset();
  wait_clear();
  write_streams(4, 40, 1);
  commit_and_retire(32'd1000);
  lookup(0, 40, 32'd1000);
  lookup(1, 41, 32'd1001);
  expect_read(REG_STATION_SEQ, 32'd1001, "STATION_SEQ before the pause");
  lookup(0, 40, 32'd1100);
  check(last_response[0].result == LOOKUP_SEQ_ERROR, "first header after the pause");
  lookup(1, 41, 32'd1100);
  check(last_response[1].result == LOOKUP_SEQ_ERROR, "second header after the pause");
  lookup(2, 42, 32'd1101);
  check(last_response[2].result == LOOKUP_SEQ_ERROR, "third header after the pause");
  expect_read(REG_STATION_SEQ, 32'd1001, "STATION_SEQ during the resync run");
  lookup(3, 43, 32'd1102);
  check(last_response[3].result == LOOKUP_ROUTED, "fourth header did not move G");
  expect_read(REG_STATION_SEQ, 32'd1102, "STATION_SEQ after the resync");
  lookup(0, 40, 32'd1101);
  check(last_response[0].result == LOOKUP_ROUTED, "header behind the new G");

  // An inconsistent header restarts the run, an in-range one ends it
  lookup(0, 40, 32'd2000);
  lookup(0, 40, 32'd2001);
  lookup(0, 40, 32'd3000);
  lookup(0, 40, 32'd2002);
  lookup(0, 40, 32'd2003);
  lookup(0, 40, 32'd1103);
  lookup(0, 40, 32'd2004);
  lookup(0, 40, 32'd2005);
  lookup(0, 40, 32'd2006);
  check(last_response[0].result == LOOKUP_SEQ_ERROR, "third header of a fresh run");
  expect_read(REG_STATION_SEQ, 32'd1103, "STATION_SEQ after broken runs");
  lookup(0, 40, 32'd2010);
  check(last_response[0].result == LOOKUP_ROUTED, "fourth header within J of C did not move G");
  expect_read(REG_STATION_SEQ, 32'd2010, "STATION_SEQ after the second resync");

  // Unrouted headers take part in the run
  lookup(1, 500, 32'd9000);
  lookup(1, 501, 32'd9001);
  lookup(1, 502, 32'd9002);
  lookup(1, 503, 32'd9003);
  check(last_response[1].result == LOOKUP_UNROUTED, "unrouted fourth header");
  expect_read(REG_STATION_SEQ, 32'd9003, "STATION_SEQ moved by unrouted headers");

  // N behind G by the serial rule, though larger as a number
  commit_and_retire(32'hFFFF_FFF0);
  check(route_bus.boundary == 32'd9004, "late commit behind G");
  end_test();
endtask

task automatic test_arm_ordering();
  logic error;
  int   shadow_routed;
  int   active_routed;
  int   active_port;
  int   shadow_port;
  begin_test("lookups just before and after arming");
  apply_reset();
  wait_clear();
  shadow_routed = 0;
  active_routed = 0;
  for (int stream = 0; stream < 16; stream++) begin
    table_write(stream, entry_word(1, stream, 0, 16'h0A00 + stream));
  end
  commit_and_retire(32'd300);
  active_port = 0;
  for (int round = 0; round < 12; round++) begin
    seq_t boundary;
    shadow_port = 2 - active_port;
    for (int stream = 0; stream < 16; stream++) begin
      table_write(stream, entry_word(1, stream, shadow_port, 16'h0B00 + 16 * round + stream));
    end
    boundary     = model_g + 32'($urandom_range(3, 1));
    retire_allow = 1'b0;
    fork
      begin
        repeat ($urandom_range(8)) @(negedge clk);
        commit_command(boundary, error);
      end
    join_none
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic int requester = port;
      fork
        for (int number = 0; number < 8; number++) begin
          lookup(requester, $urandom_range(15), model_g + 32'($urandom_range(3)));
          if (last_response[requester].result == LOOKUP_ROUTED) begin
            if (last_response[requester].use_shadow) begin
              shadow_routed++;
              check(last_response[requester].port == port_t'(shadow_port),
                    "shadow lookup with the active port");
            end else begin
              active_routed++;
              check(last_response[requester].port == port_t'(active_port),
                    "active lookup with the shadow port");
            end
          end
        end
      join_none
    end
    wait fork;
    retire_allow = 1'b1;
    wait_commit_done();
    active_port = shadow_port;
  end
  check(shadow_routed > 0 && active_routed > 0, $sformatf(
        "ordering not exercised: %0d shadow, %0d active", shadow_routed, active_routed));
  end_test();
endtask

// ---------------------------------------------------------------------------
// Counters and interrupt
// ---------------------------------------------------------------------------
task automatic test_counters();
  ingress_events_t        events       [NUM_PORTS];
  stream_events_t         stream_pulse;
  logic                   error;
  logic            [31:0] data;
  int                     waits;
  begin_test("counters");
  apply_reset();
  wait_clear();
  for (int trial = 0; trial < 60; trial++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      events[port] = ingress_events_t'($urandom());
    end
    fork
      pulse_ingress(events);
      pulse_stream(stream_events_t'($urandom()));
      pulse_egress($urandom_range(NUM_PORTS - 1), 1'($urandom()), 1'($urandom()));
    join
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    events[port] = '{
        malformed: 1,
        unrouted: 1,
        seq_error: 1,
        no_slot: 1,
        late: 1,
        duplicate: 1
    };
  end
  fork
    pulse_ingress(events);
    pulse_stream('{late: 1, duplicate: 1, overrun: 1, flush_done: 1});
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic int output_port = port;
      pulse_egress(output_port, 1'b1, 1'b1);
    end
  join
  check_counters("after random events");

  // Clear and increment in one cycle leave the increment
  fork
    begin
      apb(1'b1, REG_COUNTER_BASE + 14'(4 * CNT_LATE), 32'h0, 4'hF, data, error, waits);
    end
    begin
      @(negedge clk);
      @(negedge clk);
      for (int port = 0; port < 3; port++) ingress_events[port].late = 1'b1;
      stream_events.late = 1'b1;
      @(negedge clk);
      for (int port = 0; port < 3; port++) ingress_events[port].late = 1'b0;
      stream_events.late = 1'b0;
    end
  join
  model_counts[CNT_LATE] = 32'd4;
  check(waits == 0, "counter write waited");
  expect_read(REG_COUNTER_BASE + 14'(4 * CNT_LATE), 32'd4, "late counter after clear and add");

  // Partial strobes clear only their bytes
  model_counts[CNT_MALFORMED] = model_counts[CNT_MALFORMED] & 32'hFFFF_FF00;
  apb(1'b1, REG_COUNTER_BASE + 14'(4 * CNT_MALFORMED), 32'h0, 4'b0001, data, error, waits);
  check(!error, "counter partial clear refused");
  clear_all_counters();
  check_counters("after clearing");
  end_test();
endtask

task automatic test_count_limit();
  ingress_events_t events[NUM_PORTS];
  begin_test("counter saturation");
  apply_reset();
  wait_clear();
  @(negedge clk);
  force u_ctrl.u_counters.g_counter[3].value_q = 32'hFFFF_FFFD;
  force u_ctrl.u_counters.g_counter[8].value_q = 32'hFFFF_FFFE;
  @(negedge clk);
  release u_ctrl.u_counters.g_counter[3].value_q;
  release u_ctrl.u_counters.g_counter[8].value_q;
  model_counts[CNT_NO_SLOT]   = 32'hFFFF_FFFD;
  model_counts[CNT_DISCARDED] = 32'hFFFF_FFFE;
  check_counters("after preload");
  for (int port = 0; port < NUM_PORTS; port++) begin
    events[port] = '0;
    events[port].no_slot = 1'b1;
  end
  pulse_ingress(events);
  check_counters("after four no-slot events");
  pulse_egress(1, 1'b0, 1'b1);
  check_counters("after one discard");
  pulse_egress(2, 1'b0, 1'b1);
  pulse_ingress(events);
  check_counters("at saturation");
  expect_write(REG_COUNTER_BASE + 14'(4 * CNT_NO_SLOT), 32'hFFFF_FFFF, 1'b0, "no-slot counter");
  model_counts[CNT_NO_SLOT] = '0;
  check_counters("after clearing a saturated counter");
  end_test();
endtask

task automatic test_interrupts();
  ingress_events_t        events[NUM_PORTS];
  ingress_events_t        none  [NUM_PORTS];
  logic                   error;
  logic            [31:0] data;
  int                     waits;
  begin_test("interrupt causes set, masked and cleared");
  apply_reset();
  wait_clear();
  for (int port = 0; port < NUM_PORTS; port++) none[port] = '0;
  write_streams(2, 0, 1);

  for (int cause = 0; cause < IRQ_CAUSES; cause++) begin
    expect_write(REG_IRQ_ENABLE, 32'hFF & ~(32'h1 << cause), 1'b0, "IRQ_ENABLE");
    case (cause)
      IRQ_COMMIT_DONE: commit_and_retire(32'd100 + 32'(cause));
      IRQ_REFUSED: begin
        flush_refuse = 1'b1;
        expect_write(REG_COMMAND, 32'h0000_0302, 1'b1, "refused flush");
        model_add(CNT_REFUSED, 1);
        model_irq[IRQ_REFUSED] = 1'b1;
        flush_refuse = 1'b0;
      end
      IRQ_LATE_COMMIT: commit_and_retire(32'd3);
      IRQ_MALFORMED, IRQ_SEQ_ERROR, IRQ_NO_SLOT: begin
        events = none;
        events[cause%NUM_PORTS].malformed = (cause == IRQ_MALFORMED);
        events[cause%NUM_PORTS].seq_error = (cause == IRQ_SEQ_ERROR);
        events[cause%NUM_PORTS].no_slot = (cause == IRQ_NO_SLOT);
        pulse_ingress(events);
      end
      IRQ_OVERRUN: pulse_stream('{late: 0, duplicate: 0, overrun: 1, flush_done: 0});
      default: begin
        @(negedge clk);
        egress_events[2].stalled = 1'b1;
        model_irq[IRQ_OUTPUT_STALL] = 1'b1;
      end
    endcase
    repeat (2) @(negedge clk);
    check(model_irq[cause] === 1'b1, $sformatf("case did not raise cause %0d", cause));
    expect_write(REG_IRQ_STATUS, 32'hFF & ~(32'h1 << cause), 1'b0, "IRQ_STATUS side causes");
    model_irq = model_irq & (8'h1 << cause);
    check_irq_status($sformatf("after cause %0d", cause));
    check(irq === 1'b0, $sformatf("irq with cause %0d masked", cause));
    expect_write(REG_IRQ_ENABLE, 32'hFF, 1'b0, "IRQ_ENABLE");
    @(negedge clk);
    check(irq === 1'b1, $sformatf("no irq for cause %0d enabled", cause));
    expect_write(REG_IRQ_STATUS, 32'h1 << cause, 1'b0, "IRQ_STATUS clear");
    model_irq[cause] = 1'b0;
    @(negedge clk);
    check_irq_status($sformatf("after clearing cause %0d", cause));
    check(irq === (|model_irq), $sformatf("irq after clearing cause %0d", cause));
    clear_all_irq();
  end

  // The stall cause is set by a rising edge only
  check(egress_events[2].stalled === 1'b1, "stall level dropped");
  expect_read(REG_OUTPUT_STALL, 32'h4, "OUTPUT_STALL");
  repeat (4) @(negedge clk);
  check_irq_status("with a steady stall");
  egress_events[2].stalled = 1'b0;
  egress_events[0].stalled = 1'b1;
  model_irq[IRQ_OUTPUT_STALL] = 1'b1;
  @(negedge clk);
  egress_events[0].stalled = 1'b0;
  expect_read(REG_OUTPUT_STALL, 32'h0, "OUTPUT_STALL after the stall");
  check_irq_status("after a second stall");
  clear_all_irq();

  // An event in the cycle of its clear keeps the cause set
  fork
    apb(1'b1, REG_IRQ_STATUS, 32'hFF, 4'hF, data, error, waits);
    begin
      @(negedge clk);
      @(negedge clk);
      ingress_events[1].malformed = 1'b1;
      stream_events.overrun       = 1'b1;
      @(negedge clk);
      ingress_events[1].malformed = 1'b0;
      stream_events.overrun       = 1'b0;
    end
  join
  model_add(CNT_MALFORMED, 1);
  model_add(CNT_OVERRUN, 1);
  model_irq = '0;
  model_irq[IRQ_MALFORMED] = 1'b1;
  model_irq[IRQ_OVERRUN] = 1'b1;
  check_irq_status("after an event and a clear in one cycle");
  check(irq === 1'b1, "irq dropped by a clear that met an event");

  // Byte strobes of the clear
  apb(1'b1, REG_IRQ_STATUS, 32'hFF, 4'b1110, data, error, waits);
  check_irq_status("after a clear without byte 0");
  expect_write(REG_IRQ_ENABLE, 32'h0, 1'b0, "IRQ_ENABLE");
  @(negedge clk);
  check(irq === 1'b0, "irq with every cause masked");
  check_counters("after the interrupt test");
  end_test();
endtask

// ---------------------------------------------------------------------------
// Flush command
// ---------------------------------------------------------------------------
task automatic test_flush_command();
  logic        error;
  logic [31:0] data;
  int          previous;
  begin_test("flush command accepted and refused");
  apply_reset();
  wait_clear();
  previous = flush_commands;
  expect_write(REG_COMMAND, 32'h0000_2A02, 1'b0, "flush of stream 42");
  check(flush_commands == previous + 1 && flush_last_stream == 6'd42, "flush not passed on");
  expect_read(REG_STATUS, 32'h0, "STATUS after an accepted flush");
  flush_refuse = 1'b1;
  expect_write(REG_COMMAND, 32'h0000_3F02, 1'b1, "refused flush");
  model_add(CNT_REFUSED, 1);
  model_irq[IRQ_REFUSED] = 1'b1;
  flush_refuse = 1'b0;
  expect_read(REG_STATUS, 32'h0000_0080, "STATUS after a refused flush");
  flush_running = 1'b1;
  expect_read(REG_STATUS, 32'h0000_0088, "STATUS with a flush running");
  flush_running = 1'b0;
  expect_write(REG_COMMAND, 32'h0000_0102, 1'b0, "flush of stream 1");
  expect_read(REG_STATUS, 32'h0, "STATUS after the next accepted flush");
  pulse_stream('{late: 0, duplicate: 0, overrun: 0, flush_done: 1});
  check_counters("after flushes");
  check_irq_status("after flushes");
  apb_read(REG_COMMAND, data, error);
  check(data === '0 && !error, "COMMAND does not read 0");
  end_test();
endtask

// ---------------------------------------------------------------------------
// Random operations
// ---------------------------------------------------------------------------
task automatic test_random();
  logic error;
  begin_test("random table writes, lookups and commits");
  apply_reset();
  wait_clear();
  write_streams(32, 0, 17);
  commit_and_retire(32'h7FFF_FFF0);
  for (int step = 0; step < 400; step++) begin
    int choice;
    choice = $urandom_range(9);
    if (choice < 4 && !model_busy) begin
      table_write($urandom_range(TABLE_ENTRIES - 1) % 640, entry_word(
                  $urandom_range(3) != 0, $urandom_range(63), $urandom_range(3), $urandom()));
    end else if (choice < 5) begin
      table_check($urandom_range(639), 1'($urandom()));
    end else if (choice < 8) begin
      lookup_burst($urandom_range(4, 1), model_g - 32'd2, model_jump + 4);
    end else if (!model_busy) begin
      retire_allow = 1'($urandom());
      commit_command(model_g + 32'($urandom_range(4)) - 32'd2, error);
    end else begin
      retire_allow = 1'b1;
      if ($urandom_range(1)) wait_commit_done();
    end
  end
  retire_allow = 1'b1;
  wait_commit_done();
  check_routes("after random operations");
  full_table_check();
  check_counters("after random operations");
  end_test();
endtask

task automatic test_retire_holdoff();
  logic error;
  begin_test("retire_ready ignored just after arming");
  apply_reset();
  wait_clear();
  write_streams(2, 0, 1);
  commit_and_retire(32'd20);

  // High only in the arm pulse cycle and the next: no retirement
  retire_allow  = 1'b0;
  retire_glitch = 1'b1;
  commit_command(32'd30, error);
  repeat (40) @(negedge clk);
  retire_glitch = 1'b0;
  check(retire_count == 1, "retired on retire_ready within two cycles of the arm");
  retire_allow = 1'b1;
  wait_commit_done();

  // High throughout: retirement once the two cycles have passed
  table_write(1, entry_word(1, 1, 3, 16'h3333));
  retire_stuck = 1'b1;
  commit_command(32'd40, error);
  wait_commit_done();
  retire_stuck = 1'b0;
  check(retire_count == 3 && retire_cycle - arm_cycle >= 3, $sformatf(
        "retired %0d cycles after the arm pulse", retire_cycle - arm_cycle));
  check_routes("after commits with retire_ready held high");
  end_test();
endtask

task automatic test_outputs_in_reset();
  begin_test("outputs low in reset");
  apply_reset();
  wait_clear();
  expect_write(REG_IRQ_ENABLE, 32'hFF, 1'b0, "IRQ_ENABLE");
  pulse_stream('{late: 0, duplicate: 0, overrun: 1, flush_done: 0});
  @(negedge clk);
  check(irq === 1'b1, "no irq before reset");
  rst_n = 1'b0;
  psel  = 1'b1;
  #1;
  check(irq === 1'b0, "irq high in the first reset cycle");
  @(negedge clk);
  penable = 1'b1;
  #1;
  check(pready === 1'b0 && pslverr === 1'b0 && prdata === '0, "APB answered in reset");
  @(negedge clk);
  psel    = 1'b0;
  penable = 1'b0;
  rst_n   = 1'b1;
  reset_end_cycle = cycle;
  model_reset();
  #1;
  check(irq === 1'b0 && table_bus.clearing === 1'b1, "state after reset");
  wait_clear();
  check_irq_status("after reset");
  end_test();
endtask

task automatic run_tests();
  test_reset_register_access();
  test_reset_table_access();
  test_reset_values();
  test_register_readback();
  test_range_checks();
  test_jump_and_lag();
  test_strobes();
  test_unmapped();
  test_table_access();
  test_duplicate_mapping();
  test_first_commit();
  test_lookups();
  test_late_commit();
  test_rebase_detached();
  test_copy_back();
  test_refused_during_commit();
  test_locked_registers();
  test_resync();
  test_arm_ordering();
  test_counters();
  test_count_limit();
  test_interrupts();
  test_flush_command();
  test_retire_holdoff();
  test_outputs_in_reset();
  test_random();
endtask
