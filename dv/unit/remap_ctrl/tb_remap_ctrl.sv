// =============================================================================
// tb_remap_ctrl.sv : unit testbench of the remap table and control
// =============================================================================

`timescale 1ns / 1ps

module tb_remap_ctrl;
  import cpr_pkg::*;

  localparam int NUM_PORTS = 4;
  localparam int NUM_STREAMS = 64;
  localparam realtime PERIOD = 15.625ns;
  localparam longint WATCHDOG_CYCLES = 600000;
  localparam int APB_WAIT_LIMIT = 4000;
  localparam int CLEAR_CYCLES = 1024;
  localparam logic [31:0] ENTRY_BITS = 32'hBF03_FFFF;

  // Register layout as the register map gives it
  localparam logic [31:0] RESET_ID = 32'h4350_5201;
  localparam logic [31:0] RESET_RUN = 32'h0000_0102;
  localparam logic [31:0] RESET_TICK = 32'd64;
  localparam logic [31:0] RESET_LAG = 32'd4;
  localparam logic [31:0] RESET_TIMEOUT = 32'd100;
  localparam logic [31:0] RESET_JUMP = 32'd4;
  localparam logic [31:0] RESET_ADMIT = 32'd1024;
  localparam logic [31:0] RESET_STREAMCAP = 32'd16;
  localparam logic [31:0] RESET_OUTCAP = 32'd96;
  localparam logic [31:0] RESET_STALL = 32'd4096;
  localparam logic [31:0] RESET_OUTEN = 32'hF;
  localparam int LOWEST_ADMIT = 64;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  longint reset_end_cycle;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Bus signals
  // ---------------------------------------------------------------------------
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic            [APB_ADDR_BITS-1:0] paddr;
  logic            [             31:0] pwdata;
  logic            [              3:0] pstrb;
  logic            [              2:0] pprot;
  logic                                pready;
  logic            [             31:0] prdata;
  logic                                pslverr;
  logic                                irq;
  config_t                             cfg;

  ingress_events_t                     ingress_events[NUM_PORTS];
  egress_events_t                      egress_events [NUM_PORTS];
  stream_events_t                      stream_events;
  remap_events_t                       remap_events;

  logic            [    NUM_PORTS-1:0] req_valid;
  table_index_t                        req_index     [NUM_PORTS];
  seq_t                                req_seq       [NUM_PORTS];

  cpr_lookup_if lookup_bus[NUM_PORTS] ();
  cpr_early_if early_bus ();
  cpr_route_if #(.NUM_STREAMS(NUM_STREAMS)) route_bus ();
  cpr_table_if table_bus ();
  cpr_flush_if flush_bus ();

  logic           [NUM_PORTS-1:0] req_ready;
  logic           [NUM_PORTS-1:0] rsp_valid;
  lookup_result_e                 rsp_result[NUM_PORTS];
  stream_t                        rsp_stream[NUM_PORTS];
  port_t                          rsp_port  [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign lookup_bus[port].req_valid  = req_valid[port];
    assign lookup_bus[port].req_source = req_index[port][TABLE_INDEX_BITS-1:GROUP_BITS];
    assign lookup_bus[port].req_group  = req_index[port][GROUP_BITS-1:0];
    assign lookup_bus[port].req_seq    = req_seq[port];
    assign req_ready[port]  = lookup_bus[port].req_ready;
    assign rsp_valid[port]  = lookup_bus[port].rsp_valid;
    assign rsp_result[port] = lookup_bus[port].rsp_result;
    assign rsp_stream[port] = lookup_bus[port].rsp_stream;
    assign rsp_port[port]   = lookup_bus[port].rsp_port;
  end

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  cpr_remap #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS)
  ) u_remap (
    .clk      (clk),
    .rst_n    (rst_n),
    .cfg      (cfg),
    .lookup   (lookup_bus),
    .early    (early_bus),
    .route    (route_bus),
    .table_bus(table_bus),
    .events   (remap_events)
  );

  cpr_ctrl #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS)
  ) u_ctrl (
    .clk           (clk),
    .rst_n         (rst_n),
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
    .cfg           (cfg),
    .table_bus     (table_bus),
    .flush         (flush_bus),
    .ingress_events(ingress_events),
    .stream_events (stream_events),
    .egress_events (egress_events),
    .remap_events  (remap_events),
    .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // Stream stand-in
  // ---------------------------------------------------------------------------
  // Late below ne[k] when ne_active[k], duplicate at held_seq[k] when held_valid[k]
  logic    [NUM_STREAMS-1:0] ne_active;
  seq_t                      ne                [NUM_STREAMS];
  logic    [NUM_STREAMS-1:0] held_valid;
  seq_t                      held_seq          [NUM_STREAMS];
  logic                      retire_allow;
  logic                      retire_stuck;
  logic                      retire_ready;
  logic                      flush_refuse;
  logic                      flush_running;
  logic                      flush_ack;
  logic                      flush_error;
  int                        flush_commands;
  stream_t                   flush_last_stream;

  always_comb begin
    early_bus.late = ne_active[early_bus.query_stream] &&
        seq_before(early_bus.query_seq, ne[early_bus.query_stream]);
    early_bus.duplicate = held_valid[early_bus.query_stream]
                       && (held_seq[early_bus.query_stream] == early_bus.query_seq);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_ready <= 1'b0;
    end else begin
      retire_ready <= route_bus.armed && retire_allow && !route_bus.arm_pulse;
    end
  end

  // retire_stuck drives retire_ready high before and through the arm.
  // retire_glitch drives it high in the arm pulse cycle and the next only.
  logic retire_glitch;
  logic retire_glitch_high;

  initial begin
    retire_glitch_high = 1'b0;
    forever begin
      @(negedge clk);
      #1;
      if (retire_glitch && route_bus.arm_pulse) begin
        retire_glitch_high = 1'b1;
        repeat (2) @(negedge clk);
        retire_glitch_high = 1'b0;
      end
    end
  end

  assign route_bus.retire_ready = retire_ready || retire_stuck || retire_glitch_high;

  initial begin
    flush_ack   = 1'b0;
    flush_error = 1'b0;
    forever begin
      @(posedge clk);
      if (flush_bus.cmd_valid) begin
        flush_commands++;
        flush_last_stream = flush_bus.cmd_stream;
        repeat (2) @(negedge clk);
        flush_ack   = 1'b1;
        flush_error = flush_refuse;
        @(negedge clk);
        flush_ack   = 1'b0;
        flush_error = 1'b0;
      end
    end
  end

  assign flush_bus.cmd_ack   = flush_ack;
  assign flush_bus.cmd_error = flush_error;
  assign flush_bus.running   = flush_running;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  logic   [31:0] model_shadow         [TABLE_ENTRIES];
  logic   [31:0] model_active         [TABLE_ENTRIES];
  logic          model_g_valid;
  seq_t          model_g;
  seq_t          model_candidate;
  int            model_count;
  logic          model_armed;
  logic          model_busy;
  logic          model_commit_pending;
  seq_t          model_boundary;
  seq_t          model_commit_n;
  epoch_t        model_epoch;
  int            model_jump;
  int            model_lag;
  logic   [31:0] model_counts         [     COUNTERS];
  logic   [ 7:0] model_irq;
  logic          model_late_commit;
  logic          model_rebase;

  typedef struct {
    lookup_result_e result;
    stream_t        stream;
    port_t          port;
    longint         accepted;
    logic           use_shadow;
  } expect_t;

  expect_t expected           [NUM_PORTS] [$];
  expect_t last_response      [NUM_PORTS];
  int      lookups_checked;
  int      lookup_latency_min;
  int      lookup_latency_max;
  int      arm_count;
  int      retire_count;
  int      done_count;
  longint  arm_cycle;
  longint  retire_cycle;

  function automatic void model_reset();
    for (int index = 0; index < TABLE_ENTRIES; index++) begin
      model_shadow[index] = '0;
      model_active[index] = '0;
    end
    model_g_valid        = 1'b0;
    model_g              = '0;
    model_candidate      = '0;
    model_count          = 0;
    model_armed          = 1'b0;
    model_busy           = 1'b0;
    model_commit_pending = 1'b0;
    model_boundary       = '0;
    model_epoch          = '0;
    model_jump           = 4;
    model_lag            = 4;
    model_irq            = '0;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      model_counts[counter] = '0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      expected[port].delete();
    end
    arm_count    = 0;
    retire_count = 0;
    done_count   = 0;
  endfunction

  function automatic int signed_distance(input seq_t a, input seq_t b);
    logic [31:0] difference;
    difference = a - b;
    return int'(signed'(difference));
  endfunction

  function automatic logic model_attached_any();
    for (int index = 0; index < TABLE_ENTRIES; index++) begin
      if (model_active[index][31]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Expected outcome of a shadow write under the table-write rules
  function automatic logic model_write_ok(input int index, input logic [31:0] word);
    logic [31:0] masked;
    masked = word & ENTRY_BITS;
    if (model_busy) begin
      return 1'b0;
    end
    if (masked[31] && (int'(masked[29:24]) >= NUM_STREAMS || int'(masked[17:16]) >= NUM_PORTS)) begin
      return 1'b0;
    end
    if (masked[31]) begin
      for (int other = 0; other < TABLE_ENTRIES; other++) begin
        if (other != index && model_shadow[other][31]
            && (model_shadow[other][29:24] == masked[29:24])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic void model_add(input counter_e counter, input int amount);
    longint total;
    total = longint'(model_counts[counter]) + amount;
    model_counts[counter] = (total > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : total[31:0];
  endfunction

  function automatic expect_t model_lookup(input int index, input seq_t seq, input int port_number);
    expect_t        outcome;
    logic    [31:0] word;
    logic           error;
    int             distance;
    int             candidate_distance;
    int             next_count;

    outcome.use_shadow = model_armed && (signed_distance(seq, model_boundary) >= 0);
    word = outcome.use_shadow ? model_shadow[index] : model_active[index];

    error = 1'b0;
    if (model_g_valid) begin
      distance = signed_distance(seq, model_g);
      if (distance <= model_jump) begin
        model_count = 0;
        if (distance > 0) begin
          model_g = seq;
        end
      end else begin
        candidate_distance = signed_distance(seq, model_candidate);
        if (model_count > 0 && candidate_distance >= 0 && candidate_distance <= model_jump) begin
          next_count = model_count + 1;
        end else begin
          next_count = 1;
        end
        if (next_count == RESYNC_HEADERS) begin
          model_g     = seq;
          model_count = 0;
        end else begin
          model_count     = next_count;
          model_candidate = seq;
          error           = 1'b1;
        end
      end
    end

    outcome.stream = word[31] ? word[29:24] : '0;
    outcome.port   = word[31] ? word[17:16] : '0;
    if (!word[31]) begin
      outcome.result = LOOKUP_UNROUTED;
    end else if (error) begin
      outcome.result = LOOKUP_SEQ_ERROR;
    end else if (ne_active[word[29:24]] && seq_before(seq, ne[word[29:24]])) begin
      outcome.result = LOOKUP_LATE;
    end else if (held_valid[word[29:24]] && held_seq[word[29:24]] == seq) begin
      outcome.result = LOOKUP_DUPLICATE;
    end else begin
      outcome.result = LOOKUP_ROUTED;
    end
    return outcome;
  endfunction

  // Arm with the commit rules, from the model state
  function automatic void model_arm();
    model_late_commit = 1'b0;
    model_rebase      = !model_attached_any() || !model_g_valid;
    if (model_rebase) begin
      model_boundary = model_commit_n;
      model_g        = model_commit_n - 1;
      model_g_valid  = 1'b1;
      model_count    = 0;
    end else if (signed_distance(model_commit_n, model_g) > 0) begin
      model_boundary = model_commit_n;
    end else begin
      model_boundary    = model_g + 1;
      model_late_commit = 1'b1;
      model_add(CNT_LATE_COMMITS, 1);
      model_irq[IRQ_LATE_COMMIT] = 1'b1;
    end
    model_armed = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Test bookkeeping
  // ---------------------------------------------------------------------------
  int    tests_passed;
  int    tests_failed;
  int    test_errors;
  int    monitor_errors;
  string test_name;

  function automatic void check(input logic condition, input string message);
    if (condition !== 1'b1) begin
      test_errors++;
      $display("[%0d] %s: %s", cycle, test_name, message);
    end
  endfunction

  task automatic begin_test(input string name);
    test_name   = name;
    test_errors = 0;
  endtask

  task automatic end_test();
    if (monitor_errors != 0) begin
      test_errors += monitor_errors;
      monitor_errors = 0;
    end
    if (test_errors == 0) begin
      tests_passed++;
      $display("[%0d] %s: passed", cycle, test_name);
    end else begin
      tests_failed++;
      $display("[%0d] %s: FAILED with %0d errors", cycle, test_name, test_errors);
    end
  endtask

  function automatic void monitor_fail(input string message);
    monitor_errors++;
    $display("[%0d] %s (monitor): %s", cycle, test_name, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  // Samples after the falling edge, when every input of the next rising edge
  // is settled. Retire, then arm, then lookups: the order the units give.
  initial begin
    forever begin
      @(negedge clk);
      #1;
      if (rst_n) begin
        if (route_bus.retire_pulse) begin
          retire_count++;
          retire_cycle = cycle;
          if (!model_armed) begin
            monitor_fail("retire without an armed commit");
          end
          if (!retire_allow) begin
            monitor_fail("retire before the stream side allowed it");
          end
          for (int index = 0; index < TABLE_ENTRIES; index++) begin
            model_active[index] = model_shadow[index];
          end
          model_armed = 1'b0;
          model_epoch = model_epoch + 1;
          if (route_bus.epoch !== model_epoch) begin
            monitor_fail($sformatf(
                         "epoch %0d after retire, expected %0d", route_bus.epoch, model_epoch));
          end
        end

        if (remap_events.commit_done) begin
          done_count++;
          model_busy = 1'b0;
          model_irq[IRQ_COMMIT_DONE] = 1'b1;
        end

        if (route_bus.arm_pulse) begin
          arm_count++;
          arm_cycle = cycle;
          if (!model_commit_pending) begin
            monitor_fail("arm without a commit command");
          end
          model_commit_pending = 1'b0;
          model_arm();
          if (route_bus.boundary !== model_boundary) begin
            monitor_fail($sformatf("boundary %0d, expected %0d", route_bus.boundary, model_boundary
                         ));
          end
          if (route_bus.g !== model_g || route_bus.g_valid !== 1'b1) begin
            monitor_fail($sformatf("G %0d at arm, expected %0d", route_bus.g, model_g));
          end
          if (route_bus.rebase_pulse !== model_rebase) begin
            monitor_fail("rebase pulse differs from the commit rules");
          end
          if (remap_events.late_commit !== model_late_commit) begin
            monitor_fail("late commit event differs from the commit rules");
          end
          if (route_bus.armed !== 1'b1) begin
            monitor_fail("not armed with the arm pulse");
          end
        end else if (route_bus.rebase_pulse || remap_events.late_commit) begin
          monitor_fail("rebase or late commit without arm");
        end

        for (int port = 0; port < NUM_PORTS; port++) begin
          if (req_valid[port] && req_ready[port]) begin
            expect_t outcome;
            outcome = model_lookup(int'(req_index[port]), req_seq[port], port);
            outcome.accepted = cycle;
            expected[port].push_back(outcome);
          end
        end

        for (int port = 0; port < NUM_PORTS; port++) begin
          if (rsp_valid[port]) begin
            expect_t outcome;
            int      latency;
            if (expected[port].size() == 0) begin
              monitor_fail($sformatf("response on port %0d without a request", port));
            end else begin
              outcome = expected[port].pop_front();
              latency = int'(cycle - outcome.accepted);
              if (latency < lookup_latency_min) lookup_latency_min = latency;
              if (latency > lookup_latency_max) lookup_latency_max = latency;
              lookups_checked++;
              last_response[port].result = rsp_result[port];
              last_response[port].stream = rsp_stream[port];
              last_response[port].port = rsp_port[port];
              last_response[port].use_shadow = outcome.use_shadow;
              if (rsp_result[port] !== outcome.result) begin
                monitor_fail($sformatf(
                             "port %0d result %s, expected %s",
                             port,
                             rsp_result[port].name(),
                             outcome.result.name()
                             ));
              end else if (rsp_stream[port] !== outcome.stream
                           || rsp_port[port] !== outcome.port) begin
                monitor_fail($sformatf(
                             "port %0d stream %0d port %0d, expected %0d %0d",
                             port,
                             rsp_stream[port],
                             rsp_port[port],
                             outcome.stream,
                             outcome.port
                             ));
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  longint apb_complete_cycle;

  task automatic apb(input logic write, input logic [APB_ADDR_BITS-1:0] address,
                     input logic [31:0] data, input logic [3:0] strobe, output logic [31:0] rdata,
                     output logic error, output int waits);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #1;
    while (pready !== 1'b1 && waits < APB_WAIT_LIMIT) begin
      @(negedge clk);
      #1;
      waits++;
    end
    if (pready !== 1'b1) begin
      check(1'b0, $sformatf("APB access to 0x%04h never completed", address));
    end
    rdata              = prdata;
    error              = pslverr;
    apb_complete_cycle = cycle;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_BITS-1:0] address, input logic [31:0] data,
                           output logic error);
    logic [31:0] unused_data;
    int          waits;
    apb(1'b1, address, data, 4'hF, unused_data, error, waits);
  endtask

  task automatic apb_read(input logic [APB_ADDR_BITS-1:0] address, output logic [31:0] data,
                          output logic error);
    int waits;
    apb(1'b0, address, '0, 4'h0, data, error, waits);
  endtask

  task automatic expect_read(input logic [APB_ADDR_BITS-1:0] address, input logic [31:0] value,
                             input string what);
    logic [31:0] data;
    logic        error;
    apb_read(address, data, error);
    check(!error, $sformatf("%s read gave PSLVERR", what));
    check(data === value, $sformatf("%s reads 0x%08h, expected 0x%08h", what, data, value));
  endtask

  task automatic expect_write(input logic [APB_ADDR_BITS-1:0] address, input logic [31:0] value,
                              input logic refuse, input string what);
    logic error;
    apb_write(address, value, error);
    check(error === refuse, $sformatf(
          "%s write of 0x%08h: PSLVERR %0b, expected %0b", what, value, error, refuse));
  endtask

  // ---------------------------------------------------------------------------
  // Table and commit helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] entry_word(input logic valid, input int stream, input int port,
                                             input int dest);
    return {valid, 1'b0, 6'(stream), 6'd0, 2'(port), 16'(dest)};
  endfunction

  task automatic table_write(input int index, input logic [31:0] word);
    logic error;
    logic expect_ok;
    expect_ok = model_write_ok(index, word);
    apb_write(REG_SHADOW_BASE + 14'(4 * index), word, error);
    check(error === !expect_ok, $sformatf(
          "shadow write %0d = 0x%08h: PSLVERR %0b, expected %0b", index, word, error, !expect_ok));
    if (expect_ok && !error) begin
      model_shadow[index] = word & ENTRY_BITS;
    end
  endtask

  // A read that meets a retire may see the active entry before or after it
  task automatic table_check(input int index, input logic active);
    logic [31:0] data;
    logic        error;
    logic [31:0] want;
    logic [31:0] want_before;
    int          retires;
    retires     = retire_count;
    want_before = active ? model_active[index] : model_shadow[index];
    apb_read((active ? REG_ACTIVE_BASE : REG_SHADOW_BASE) + 14'(4 * index), data, error);
    want = active ? model_active[index] : model_shadow[index];
    check(!error, $sformatf("%s read %0d gave PSLVERR", active ? "active" : "shadow", index));
    check(data === want || (retire_count != retires && data === want_before), $sformatf(
          "%s entry %0d reads 0x%08h, expected 0x%08h",
          active ? "active" : "shadow",
          index,
          data,
          want
          ));
  endtask

  task automatic commit_command(input seq_t boundary, output logic error);
    logic refuse;
    expect_write(REG_BOUNDARY, boundary, 1'b0, "BOUNDARY");
    model_commit_n = boundary;
    refuse = model_busy || (cycle - reset_end_cycle < CLEAR_CYCLES);
    if (!refuse) begin
      model_commit_pending = 1'b1;
    end
    apb_write(REG_COMMAND, 32'h1, error);
    check(error === refuse, $sformatf("commit command: PSLVERR %0b, expected %0b", error, refuse));
    if (refuse) begin
      model_add(CNT_REFUSED, 1);
      model_irq[IRQ_REFUSED] = 1'b1;
    end else begin
      model_busy = 1'b1;
    end
  endtask

  task automatic wait_commit_done();
    int waited;
    waited = 0;
    while (model_busy && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    check(!model_busy, "commit never completed");
  endtask

  task automatic commit_and_retire(input seq_t boundary);
    logic error;
    retire_allow = 1'b1;
    commit_command(boundary, error);
    wait_commit_done();
  endtask

  // ---------------------------------------------------------------------------
  // Lookup requesters
  // ---------------------------------------------------------------------------
  task automatic lookup(input int port, input int index, input seq_t seq);
    int waited;
    @(negedge clk);
    req_valid[port] = 1'b1;
    req_index[port] = table_index_t'(index);
    req_seq[port]   = seq;
    #1;
    while (req_ready[port] !== 1'b1) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    req_valid[port] = 1'b0;
    waited = 0;
    #1;
    while (rsp_valid[port] !== 1'b1 && waited < 100) begin
      @(negedge clk);
      #1;
      waited++;
    end
    check(rsp_valid[port] === 1'b1, $sformatf("no lookup response on port %0d", port));

    // The monitor records the response in this time step
    #1;
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    req_valid     = '0;
    stream_events = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      req_index[port]      = '0;
      req_seq[port]        = '0;
      ingress_events[port] = '0;
      egress_events[port]  = '0;
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n           = 1'b1;
    reset_end_cycle = cycle;
    model_reset();
  endtask

  task automatic wait_clear();
    repeat (CLEAR_CYCLES + 4) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "remap_ctrl_tests.svh"

  // ---------------------------------------------------------------------------
  // Sequence and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    tests_passed       = 0;
    lookups_checked    = 0;
    tests_failed       = 0;
    monitor_errors     = 0;
    lookup_latency_min = 1000;
    lookup_latency_max = 0;
    flush_commands     = 0;
    ne_active          = '0;
    held_valid         = '0;
    retire_allow       = 1'b0;
    retire_stuck       = 1'b0;
    retire_glitch      = 1'b0;
    flush_refuse       = 1'b0;
    flush_running      = 1'b0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      ne[stream]       = '0;
      held_seq[stream] = '0;
    end
    rst_n = 1'b0;
    drive_idle();
    model_reset();

    run_tests();

    $display("lookup latency %0d to %0d cycles over %0d lookups", lookup_latency_min,
             lookup_latency_max, lookups_checked);
    $display("remap_ctrl: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $error("remap_ctrl: %0d tests failed", tests_failed);
    end
    $finish;
  end

  initial begin
    wait (cycle >= WATCHDOG_CYCLES);
    $display("[%0d] watchdog expired in %s", cycle, test_name);
    $display("remap_ctrl: %0d passed, %0d failed", tests_passed, tests_failed + 1);
    $error("remap_ctrl: watchdog");
    $finish;
  end

endmodule
