// =============================================================================
// tb_buffer.sv : packet buffer unit testbench
// =============================================================================

module tb_buffer;
  import cpr_pkg::*;

  localparam int NUM_PORTS = 4;
  localparam int NUM_STREAMS = 64;
  localparam int NUM_SLOTS = 256;
  localparam int CLOCK_PERIOD = 10;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int MAX_OUTSTANDING = 16;
  localparam int STARVE_LIMIT = 64;
  localparam int MIN_COMMIT_GAP = 10;

  // Cycles after which every freed slot is surely back on the free list once
  // traffic has stopped: one return a cycle, plus the staged writes
  localparam int RETURN_SETTLE = NUM_SLOTS + 32;

  // Read latency from request handshake to rsp_valid, for a request that
  // finds the port idle: three pipeline cycles plus a bank wait of 0 to 7
  localparam int LATENCY_MIN = 3;
  localparam int LATENCY_MAX = 10;

  // ---------------------------------------------------------------------------
  // Clock, reset, configuration
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  config_t     cfg;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  cpr_slot_if slot_bus[NUM_PORTS] ();
  cpr_write_if write_bus[NUM_PORTS] ();
  cpr_read_if read_bus[NUM_PORTS] ();

  cpr_buffer #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS),
    .NUM_SLOTS  (NUM_SLOTS)
  ) u_dut (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg),
    .slot (slot_bus),
    .write(write_bus),
    .read (read_bus)
  );

  // Interface arrays need constant indices, so agents drive these instead
  logic        req_valid    [NUM_PORTS];
  stream_t     req_stream   [NUM_PORTS];
  port_t       req_port     [NUM_PORTS];
  user_flags_t req_flags    [NUM_PORTS];
  logic        grant        [NUM_PORTS];
  slot_t       grant_slot   [NUM_PORTS];
  logic        refuse       [NUM_PORTS];

  logic        write_valid  [NUM_PORTS];
  logic        write_ready  [NUM_PORTS];
  slot_t       write_slot   [NUM_PORTS];
  beat_index_t write_beat   [NUM_PORTS];
  beat_t       write_data   [NUM_PORTS];
  logic        write_last   [NUM_PORTS];
  logic        write_release[NUM_PORTS];

  logic        read_valid   [NUM_PORTS];
  logic        read_ready   [NUM_PORTS];
  slot_t       read_slot    [NUM_PORTS];
  beat_index_t read_beat    [NUM_PORTS];
  logic        rsp_valid    [NUM_PORTS];
  beat_t       rsp_data     [NUM_PORTS];
  slot_t       flags_slot   [NUM_PORTS];
  user_flags_t flags        [NUM_PORTS];
  logic        free_valid   [NUM_PORTS];
  logic        free_ready   [NUM_PORTS];
  slot_t       free_slot    [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_links
    assign slot_bus[port].req_valid     = req_valid[port];
    assign slot_bus[port].req_stream    = req_stream[port];
    assign slot_bus[port].req_port      = req_port[port];
    assign slot_bus[port].req_flags     = req_flags[port];
    assign grant[port]                  = slot_bus[port].grant;
    assign grant_slot[port]             = slot_bus[port].grant_slot;
    assign refuse[port]                 = slot_bus[port].refuse;

    assign write_bus[port].valid        = write_valid[port];
    assign write_bus[port].slot         = write_slot[port];
    assign write_bus[port].beat         = write_beat[port];
    assign write_bus[port].data         = write_data[port];
    assign write_bus[port].last         = write_last[port];
    assign write_bus[port].release_slot = write_release[port];
    assign write_ready[port]            = write_bus[port].ready;

    assign read_bus[port].req_valid     = read_valid[port];
    assign read_bus[port].req_slot      = read_slot[port];
    assign read_bus[port].req_beat      = read_beat[port];
    assign read_ready[port]             = read_bus[port].req_ready;
    assign rsp_valid[port]              = read_bus[port].rsp_valid;
    assign rsp_data[port]               = read_bus[port].rsp_data;
    assign read_bus[port].flags_slot    = flags_slot[port];
    assign flags[port]                  = read_bus[port].flags;
    assign read_bus[port].free_valid    = free_valid[port];
    assign read_bus[port].free_slot     = free_slot[port];
    assign free_ready[port]             = read_bus[port].free_ready;
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int passed;
  int failed;

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL: %s", cycle, message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  class Packet;
    int          id;
    int          slot;
    int          stream;
    int          output_port;
    user_flags_t flags;
    int          beats;
    beat_t       data        [SLOT_BEATS];
    int unsigned ready_cycle;
    bit          discard;
  endclass

  Packet       slot_owner         [  NUM_SLOTS];
  int          model_stream       [NUM_STREAMS];
  int          model_output       [  NUM_PORTS];
  int          allocated;
  int          next_id;

  Packet       held_queue         [  NUM_PORTS] [$];
  Packet       expect_packet      [  NUM_PORTS] [$];
  int          expect_beat        [  NUM_PORTS] [$];
  int unsigned expect_cycle       [  NUM_PORTS] [$];
  bit          expect_idle        [  NUM_PORTS] [$];
  int          free_queue         [  NUM_PORTS] [$];
  int          outstanding        [  NUM_PORTS];
  bit          writer_busy        [  NUM_PORTS];
  bit          reader_busy        [  NUM_PORTS];

  int          latency_min;
  int          latency_max;
  int          idle_latency_min;
  int          idle_latency_max;
  int          beats_checked;
  int          grants_seen;
  int          stalls_seen;
  int          refusals_seen;
  int          settled_requests;

  // A freed slot still counts for its owner in the buffer until it is back
  // on the free list, which the ports do not show. It is kept here as
  // returning until it is granted again or traffic has settled, so the
  // buffer's count lies between the owned count and owned plus returning.
  bit          returning          [  NUM_SLOTS];
  int          returning_stream   [  NUM_SLOTS];
  int          returning_output   [  NUM_SLOTS];
  int          return_stream      [NUM_STREAMS];
  int          return_output      [  NUM_PORTS];

  // Counts as the buffer's registers hold them in this cycle
  int          cycle_stream       [NUM_STREAMS];
  int          cycle_output       [  NUM_PORTS];
  int          cycle_return_stream[NUM_STREAMS];
  int          cycle_return_output[  NUM_PORTS];

  // Traffic knobs, set per phase
  bit          running;
  bit          readers_paused;
  int          write_idle_percent;
  int          read_idle_percent;
  int          truncate_percent;
  int          drop_percent;
  int          discard_percent;
  int          withdraw_percent;
  int          stream_span;
  bit          expect_no_stall;

  function automatic void returns_settled();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      returning[slot] = 1'b0;
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      return_stream[stream] = 0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      return_output[port] = 0;
    end
  endfunction

  function automatic void model_reset();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_owner[slot] = null;
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      model_stream[stream] = 0;
    end
    returns_settled();
    for (int port = 0; port < NUM_PORTS; port++) begin
      model_output[port] = 0;
      held_queue[port].delete();
      expect_packet[port].delete();
      expect_beat[port].delete();
      expect_cycle[port].delete();
      expect_idle[port].delete();
      free_queue[port].delete();
      outstanding[port] = 0;
      writer_busy[port] = 1'b0;
      reader_busy[port] = 1'b0;
    end
    allocated = 0;
  endfunction

  function automatic void model_grant(input int port, input int slot, input Packet packet);
    grants_seen++;
    check(slot < NUM_SLOTS, $sformatf("port %0d granted slot %0d out of range", port, slot));
    if (slot >= NUM_SLOTS) begin
      return;
    end
    check(slot_owner[slot] == null, $sformatf(
          "slot %0d granted to port %0d while still owned", slot, port));
    check(model_stream[packet.stream] < int'(cfg.stream_cap), $sformatf(
          "stream %0d granted at count %0d, cap %0d",
          packet.stream,
          model_stream[packet.stream],
          cfg.stream_cap
          ));
    check(model_output[packet.output_port] < int'(cfg.output_cap), $sformatf(
          "output %0d granted at count %0d, cap %0d",
          packet.output_port,
          model_output[packet.output_port],
          cfg.output_cap
          ));
    if (returning[slot]) begin
      returning[slot] = 1'b0;
      return_stream[returning_stream[slot]]--;
      return_output[returning_output[slot]]--;
    end
    packet.slot = slot;
    slot_owner[slot] = packet;
    model_stream[packet.stream]++;
    model_output[packet.output_port]++;
    allocated++;
  endfunction

  function automatic void model_free(input int slot);
    Packet packet;
    packet = slot_owner[slot];
    check(packet != null, $sformatf("free of unowned slot %0d", slot));
    if (packet == null) begin
      return;
    end
    model_stream[packet.stream]--;
    model_output[packet.output_port]--;
    allocated--;
    slot_owner[slot]       = null;
    returning[slot]        = 1'b1;
    returning_stream[slot] = packet.stream;
    returning_output[slot] = packet.output_port;
    return_stream[packet.stream]++;
    return_output[packet.output_port]++;
  endfunction

  function automatic bit model_eligible(input int port);
    return (model_stream[req_stream[port]] < int'(cfg.stream_cap)) &&
           (model_output[req_port[port]] < int'(cfg.output_cap)) &&
           (allocated < NUM_SLOTS);
  endfunction

  function automatic Packet new_packet(input int stream, input int output_port);
    Packet packet;
    packet             = new();
    packet.id          = next_id++;
    packet.stream      = stream;
    packet.output_port = output_port;
    packet.flags       = user_flags_t'($urandom);
    case ($urandom_range(
      0, 2
    ))
      0:       packet.beats = 8;
      1:       packet.beats = 16;
      default: packet.beats = 32;
    endcase
    for (int beat = 0; beat < SLOT_BEATS; beat++) begin
      packet.data[beat] = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
    end
    return packet;
  endfunction

  // ---------------------------------------------------------------------------
  // Bus drivers
  // ---------------------------------------------------------------------------
  // Inputs change just after the falling edge and are sampled 1 ns later, so
  // a handshake seen there completes at the next rising edge.
  task automatic idle_cycles(input int percent);
    while ($urandom_range(
      0, 99
    ) < percent) begin
      @(negedge clk);
    end
  endtask

  task automatic request_slot(input int port, input Packet packet, input int give_up,
                              output bit granted, output bit refused, output int waited);
    int starved;
    waited  = 0;
    starved = 0;
    granted = 1'b0;
    refused = 1'b0;
    @(negedge clk);
    req_valid[port]  = 1'b1;
    req_stream[port] = stream_t'(packet.stream);
    req_port[port]   = port_t'(packet.output_port);
    req_flags[port]  = packet.flags;
    forever begin
      #1;
      if (grant[port]) begin
        model_grant(port, int'(grant_slot[port]), packet);
        granted = 1'b1;
        break;
      end

      // A refused request ends here, as the ingress drops its packet
      if (refuse[port]) begin
        refused = 1'b1;
        break;
      end

      starved = model_eligible(port) ? starved + 1 : 0;
      if (starved > STARVE_LIMIT) begin
        check(1'b0, $sformatf("port %0d eligible for %0d cycles without a grant", port, starved));
        starved = 0;
      end

      waited++;
      if (give_up > 0 && waited >= give_up) begin
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    req_valid[port] = 1'b0;
  endtask

  task automatic send_write(input int port, input int slot, input int beat, input beat_t data,
                            input bit last, input bit release_token);
    write_valid[port]   = 1'b1;
    write_slot[port]    = slot_t'(slot);
    write_beat[port]    = beat_index_t'(beat);
    write_data[port]    = data;
    write_last[port]    = last;
    write_release[port] = release_token;
    forever begin
      #1;
      if (write_ready[port]) begin
        break;
      end
      if (expect_no_stall) begin
        check(1'b0, $sformatf("write port %0d not ready during in-order traffic", port));
      end
      stalls_seen++;
      @(negedge clk);
    end
    @(negedge clk);
    write_valid[port] = 1'b0;
  endtask

  task automatic send_read(input int port, input Packet packet, input int beat);
    read_valid[port] = 1'b1;
    read_slot[port]  = slot_t'(packet.slot);
    read_beat[port]  = beat_index_t'(beat);
    forever begin
      #1;
      if (read_ready[port]) begin
        break;
      end
      if (expect_no_stall) begin
        check(1'b0, $sformatf("read port %0d not ready during in-order traffic", port));
      end
      @(negedge clk);
    end
    expect_idle[port].push_back(expect_packet[port].size() == 0);
    expect_packet[port].push_back(packet);
    expect_beat[port].push_back(beat);
    expect_cycle[port].push_back(cycle);
    outstanding[port]++;
    @(negedge clk);
    read_valid[port] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Agents
  // ---------------------------------------------------------------------------
  task automatic writer(input int port);
    forever begin
      Packet packet;
      bit    granted;
      bit    refused;
      int    waited;
      int    kind;
      int    count;
      bit    truncated;
      bit    dropped;

      wait (running);
      writer_busy[port] = 1'b1;
      packet = new_packet($urandom_range(0, stream_span - 1), $urandom_range(0, NUM_PORTS - 1));
      request_slot(port, packet, ($urandom_range(0, 99) < withdraw_percent) ? $urandom_range(1, 24
                   ) : 0, granted, refused, waited);

      if (granted) begin
        kind      = $urandom_range(0, 99);
        truncated = kind < truncate_percent;
        dropped   = !truncated && kind < truncate_percent + drop_percent;
        count     = truncated ? $urandom_range(0, packet.beats - 1) : packet.beats;

        for (int beat = 0; beat < count; beat++) begin
          idle_cycles(write_idle_percent);
          send_write(port, packet.slot, beat, packet.data[beat],
                     !truncated && beat == packet.beats - 1, 1'b0);
        end

        if (truncated || dropped) begin
          idle_cycles(write_idle_percent);
          send_write(port, packet.slot, 0, '0, 1'b0, 1'b1);
          model_free(packet.slot);
        end else begin
          // The stream pipeline needs at least MIN_COMMIT_GAP cycles from the
          // last beat to a release, and a discard is freed at once
          packet.discard = $urandom_range(0, 99) < discard_percent;
          packet.ready_cycle = cycle +
            (packet.discard ? 1 : MIN_COMMIT_GAP + $urandom_range(0, 30));
          held_queue[packet.output_port].push_back(packet);
        end
      end
      writer_busy[port] = 1'b0;
    end
  endtask

  task automatic reader(input int port);
    forever begin
      Packet packet;

      @(negedge clk);
      if (readers_paused || held_queue[port].size() == 0 ||
          held_queue[port][0].ready_cycle > cycle) begin
        continue;
      end

      packet            = held_queue[port].pop_front();
      reader_busy[port] = 1'b1;
      if (packet.discard) begin
        reader_busy[port] = 1'b0;
        free_queue[port].push_back(packet.slot);
        continue;
      end

      flags_slot[port] = slot_t'(packet.slot);
      #1;
      check(flags[port] == packet.flags, $sformatf(
            "slot %0d flags %0h, expected %0h", packet.slot, flags[port], packet.flags));

      for (int beat = 0; beat < packet.beats; beat++) begin
        while (outstanding[port] >= MAX_OUTSTANDING) begin
          @(negedge clk);
        end
        idle_cycles(read_idle_percent);
        send_read(port, packet, beat);
      end
      reader_busy[port] = 1'b0;
    end
  endtask

  task automatic response_monitor(input int port);
    forever begin
      @(negedge clk);
      if (rsp_valid[port]) begin
        Packet packet;
        int    beat;
        int    latency;
        bit    idle;

        if (expect_packet[port].size() == 0) begin
          check(1'b0, $sformatf("read port %0d response with no request", port));
          continue;
        end

        packet  = expect_packet[port].pop_front();
        beat    = expect_beat[port].pop_front();
        latency = int'(cycle - expect_cycle[port].pop_front());
        idle    = expect_idle[port].pop_front();
        outstanding[port]--;

        beats_checked++;
        check(rsp_data[port] == packet.data[beat], $sformatf(
              "read port %0d slot %0d beat %0d data mismatch (packet %0d)",
              port,
              packet.slot,
              beat,
              packet.id
              ));

        latency_min = (latency < latency_min) ? latency : latency_min;
        latency_max = (latency > latency_max) ? latency : latency_max;
        if (idle) begin
          check(latency >= LATENCY_MIN && latency <= LATENCY_MAX, $sformatf(
                "read port %0d idle latency %0d", port, latency));
          idle_latency_min = (latency < idle_latency_min) ? latency : idle_latency_min;
          idle_latency_max = (latency > idle_latency_max) ? latency : idle_latency_max;
        end

        if (beat == packet.beats - 1) begin
          free_queue[port].push_back(packet.slot);
        end
      end
    end
  endtask

  task automatic free_driver(input int port);
    forever begin
      int slot;
      @(negedge clk);
      if (free_queue[port].size() == 0) begin
        continue;
      end

      slot             = free_queue[port].pop_front();
      free_valid[port] = 1'b1;
      free_slot[port]  = slot_t'(slot);
      forever begin
        #1;
        if (free_ready[port]) begin
          break;
        end
        @(negedge clk);
      end
      model_free(slot);
      @(negedge clk);
      free_valid[port] = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Refusal monitor
  // ---------------------------------------------------------------------------
  // A request must be refused when the owned count is at a cap, and must not
  // be refused when the count with every returning slot is below both caps.
  // Between the two the buffer may still hold a returning slot, so only the
  // settled cycles give an exact check.
  always @(posedge clk) begin
    cycle_stream        <= model_stream;
    cycle_output        <= model_output;
    cycle_return_stream <= return_stream;
    cycle_return_output <= return_output;
  end

  always @(negedge clk) begin
    #1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      int stream;
      int output_port;
      bit owned_at_cap;
      bit held_at_cap;

      if (!rst_n || !req_valid[port]) begin
        if (refuse[port]) begin
          check(1'b0, $sformatf("port %0d refused without a request", port));
        end
        continue;
      end

      stream       = int'(req_stream[port]);
      output_port  = int'(req_port[port]);
      owned_at_cap = (cycle_stream[stream] >= int'(cfg.stream_cap)) ||
                     (cycle_output[output_port] >= int'(cfg.output_cap));
      held_at_cap  =
          (cycle_stream[stream] + cycle_return_stream[stream] >= int'(cfg.stream_cap)) ||
          (cycle_output[output_port] + cycle_return_output[output_port] >= int'(cfg.output_cap));

      if (refuse[port]) begin
        refusals_seen++;
      end
      if (owned_at_cap == held_at_cap) begin
        settled_requests++;
      end
      if (refuse[port] && grant[port]) begin
        check(1'b0, $sformatf("port %0d refused and granted in one cycle", port));
      end
      if (owned_at_cap && !refuse[port]) begin
        check(1'b0, $sformatf(
              "port %0d not refused: stream %0d at %0d of %0d, output %0d at %0d of %0d",
              port,
              stream,
              cycle_stream[stream],
              cfg.stream_cap,
              output_port,
              cycle_output[output_port],
              cfg.output_cap
              ));
      end
      if (!held_at_cap && refuse[port]) begin
        check(1'b0, $sformatf(
              "port %0d refused: stream %0d at %0d of %0d, output %0d at %0d of %0d",
              port,
              stream,
              cycle_stream[stream] + cycle_return_stream[stream],
              cfg.stream_cap,
              output_port,
              cycle_output[output_port] + cycle_return_output[output_port],
              cfg.output_cap
              ));
      end
    end
  end

  task automatic start_agents();
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic int index = port;
      fork
        writer(index);
        reader(index);
        response_monitor(index);
        free_driver(index);
      join_none
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phase helpers
  // ---------------------------------------------------------------------------
  task automatic clear_drives();
    for (int port = 0; port < NUM_PORTS; port++) begin
      req_valid[port]     = 1'b0;
      req_stream[port]    = '0;
      req_port[port]      = '0;
      req_flags[port]     = '0;
      write_valid[port]   = 1'b0;
      write_slot[port]    = '0;
      write_beat[port]    = '0;
      write_data[port]    = '0;
      write_last[port]    = 1'b0;
      write_release[port] = 1'b0;
      read_valid[port]    = 1'b0;
      read_slot[port]     = '0;
      read_beat[port]     = '0;
      flags_slot[port]    = '0;
      free_valid[port]    = 1'b0;
      free_slot[port]     = '0;
    end
  endtask

  task automatic set_caps(input int stream_cap, input int output_cap);
    cfg.stream_cap = (SLOT_BITS + 1)'(stream_cap);
    cfg.output_cap = (SLOT_BITS + 1)'(output_cap);
  endtask

  function automatic bit quiet();
    bit result;
    result = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      result &= !writer_busy[port] && !reader_busy[port] && held_queue[port].size() == 0 &&
                expect_packet[port].size() == 0 && free_queue[port].size() == 0 &&
                !free_valid[port] && !read_valid[port];
    end
    return result;
  endfunction

  task automatic drain(input string phase);
    int waited;
    running        = 1'b0;
    readers_paused = 1'b0;
    waited         = 0;
    while (!quiet() && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    check(quiet(), $sformatf("%s: traffic did not drain", phase));
    check(allocated == 0, $sformatf("%s: %0d slots still owned after drain", phase, allocated));
    repeat (RETURN_SETTLE) @(negedge clk);
    returns_settled();
  endtask

  // Every slot must come back: with the caps open, one port must be granted
  // all NUM_SLOTS slots, each once, and they are then released by tokens.
  task automatic check_all_slots(input string phase);
    bit    seen[NUM_SLOTS];
    int    distinct;
    Packet packet;
    bit    granted;
    bit    refused;
    int    waited;
    set_caps(NUM_SLOTS, NUM_SLOTS);
    distinct = 0;
    for (int index = 0; index < NUM_SLOTS; index++) begin
      seen[index] = 1'b0;
    end

    for (int index = 0; index < NUM_SLOTS; index++) begin
      packet = new_packet(index % NUM_STREAMS, index % NUM_PORTS);
      request_slot(0, packet, 8, granted, refused, waited);
      check(granted, $sformatf("%s: slot request %0d not granted", phase, index));
      if (granted && !seen[packet.slot]) begin
        seen[packet.slot] = 1'b1;
        distinct++;
      end
    end
    check(distinct == NUM_SLOTS, $sformatf("%s: %0d distinct slots granted", phase, distinct));

    // Below both caps with no free slot the request waits
    packet = new_packet(0, 0);
    request_slot(1, packet, 8, granted, refused, waited);
    check(!granted, $sformatf("%s: grant beyond the last slot", phase));
    check(!refused && waited == 8, $sformatf(
          "%s: request below the caps refused after %0d cycles with no free slot", phase, waited));

    // At a cap it is refused at once, with or without a free slot. Each
    // stream now owns 4 slots and each output 64.
    set_caps(4, NUM_SLOTS);
    packet = new_packet(0, 1);
    request_slot(1, packet, 8, granted, refused, waited);
    check(refused && !granted && waited == 0, $sformatf(
          "%s: stream at its cap with no free slot not refused at once", phase));
    set_caps(NUM_SLOTS, 64);
    packet = new_packet(1, 0);
    request_slot(2, packet, 8, granted, refused, waited);
    check(refused && !granted && waited == 0, $sformatf(
          "%s: output at its cap with no free slot not refused at once", phase));
    set_caps(NUM_SLOTS, NUM_SLOTS);

    @(negedge clk);
    for (int index = 0; index < NUM_SLOTS; index++) begin
      if (seen[index]) begin
        send_write(0, index, 0, '0, 1'b0, 1'b1);
        model_free(index);
      end
    end
    repeat (16) @(negedge clk);
  endtask

  task automatic run_phase(input string phase, input int cycles);
    running = 1'b1;
    repeat (cycles) @(negedge clk);
    drain(phase);
  endtask

  // ---------------------------------------------------------------------------
  // Directed: token frees a slot whose earlier beats are still staged
  // ---------------------------------------------------------------------------
  // Port 0 gets the last free slot, queues five beats in reverse order so that
  // each waits for its bank, then a release token. Port 1 is already waiting
  // and must get that slot only after the stale beats are written, so its own
  // packet reads back intact.
  task automatic directed_truncation();
    Packet filler      [NUM_SLOTS-1];
    Packet victim;
    Packet successor;
    bit    granted;
    bit    refused;
    int    waited;
    int    victim_slot;

    set_caps(NUM_SLOTS, NUM_SLOTS);
    for (int index = 0; index < NUM_SLOTS - 1; index++) begin
      filler[index] = new_packet(index % NUM_STREAMS, 2);
      request_slot(2, filler[index], 8, granted, refused, waited);
      check(granted, "directed: filler slot granted");
    end

    victim = new_packet(5, 1);
    request_slot(0, victim, 8, granted, refused, waited);
    check(granted, "directed: victim slot granted");
    victim_slot = victim.slot;

    successor   = new_packet(6, 3);
    fork
      begin
        @(negedge clk);
        for (int beat = 4; beat >= 0; beat--) begin
          send_write(0, victim_slot, beat, victim.data[beat], 1'b0, 1'b0);
        end
        send_write(0, victim_slot, 0, '0, 1'b0, 1'b1);
        model_free(victim_slot);
      end
      begin
        request_slot(1, successor, 0, granted, refused, waited);
        check(!refused, "directed: successor refused while waiting for a free slot");
        check(granted && successor.slot == victim_slot, $sformatf(
              "directed: successor got slot %0d, expected %0d", successor.slot, victim_slot));
        for (int beat = 0; beat < successor.beats; beat++) begin
          send_write(1, successor.slot, beat, successor.data[beat], beat == successor.beats - 1,
                     1'b0);
        end
      end
    join

    // The response monitor checks the data and frees the slot
    repeat (MIN_COMMIT_GAP) @(negedge clk);
    for (int beat = 0; beat < successor.beats; beat++) begin
      send_read(3, successor, beat);
    end

    for (int index = 0; index < NUM_SLOTS - 1; index++) begin
      send_write(2, filler[index].slot, 0, '0, 1'b0, 1'b1);
      model_free(filler[index].slot);
    end
    drain("directed");
  endtask

  // ---------------------------------------------------------------------------
  // Directed: refusals at the caps
  // ---------------------------------------------------------------------------
  // Port 0 takes every grant, so that its tokens free all held slots. The
  // other ports ask for slots that must be refused in their first cycle.
  task automatic expect_refusal(input int port, input int stream, input int output_port,
                                input string what);
    Packet packet;
    bit    granted;
    bit    refused;
    int    waited;
    packet = new_packet(stream, output_port);
    request_slot(port, packet, 8, granted, refused, waited);
    check(refused && !granted && waited == 0, $sformatf(
          "refusal: %s not refused at once (granted %0b, refused %0b after %0d cycles)",
          what, granted, refused, waited));
  endtask

  task automatic expect_grant(input int stream, input int output_port, input string what,
                              ref Packet held[$]);
    Packet packet;
    bit    granted;
    bit    refused;
    int    waited;
    packet = new_packet(stream, output_port);
    request_slot(0, packet, 8, granted, refused, waited);
    check(granted && !refused, $sformatf("refusal: %s not granted (refused %0b)", what, refused));
    if (granted) begin
      held.push_back(packet);
    end
  endtask

  task automatic release_held(input int stream, input int count, ref Packet held[$]);
    int released;
    released = 0;
    for (int index = 0; index < held.size() && released < count; index++) begin
      if (held[index].stream == stream) begin
        send_write(0, held[index].slot, 0, '0, 1'b0, 1'b1);
        model_free(held[index].slot);
        held.delete(index);
        index--;
        released++;
      end
    end
  endtask

  task automatic directed_refusal();
    Packet held[$];

    set_caps(3, 5);
    for (int index = 0; index < 3; index++) begin
      expect_grant(10, 1, "stream 10 below its cap", held);
    end
    expect_refusal(1, 10, 2, "stream 10 at its cap of 3");

    expect_grant(11, 1, "output 1 at 3 of 5", held);
    expect_grant(11, 1, "output 1 at 4 of 5", held);
    expect_refusal(2, 12, 1, "output 1 at its cap of 5");
    expect_grant(12, 3, "stream 12 on output 3", held);

    // Caps lowered under load: stream 10 holds 3 slots and stream 11 two
    set_caps(2, 5);
    expect_refusal(3, 10, 0, "stream 10 above its lowered cap");
    expect_refusal(1, 11, 0, "stream 11 at its lowered cap");
    expect_grant(12, 0, "stream 12 below the lowered cap", held);

    // Stream 10 is below its cap only once its freed slots are back
    release_held(10, 1, held);
    repeat (RETURN_SETTLE) @(negedge clk);
    returns_settled();
    expect_refusal(1, 10, 0, "stream 10 back at its lowered cap");
    release_held(10, 1, held);
    repeat (RETURN_SETTLE) @(negedge clk);
    returns_settled();
    expect_grant(10, 0, "stream 10 below its lowered cap", held);

    while (held.size() != 0) begin
      release_held(held[0].stream, 1, held);
    end
    drain("refusal");
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_drives();
    repeat (cycles) begin
      @(negedge clk);
      for (int port = 0; port < NUM_PORTS; port++) begin
        check(
          !grant[port] && !write_ready[port] && !read_ready[port] &&
              !rsp_valid[port] && !free_ready[port],
          $sformatf("port %0d output high in reset", port));
      end
    end
    model_reset();
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    wait (cycle >= WATCHDOG_CYCLES);
    check(1'b0, $sformatf("watchdog expired after %0d cycles", WATCHDOG_CYCLES));
    finish_test();
  end

  function automatic void finish_test();
    $display("read latency: %0d to %0d cycles, from an idle port %0d to %0d cycles", latency_min,
             latency_max, idle_latency_min, idle_latency_max);
    $display("beats checked %0d, grants %0d, write stalls %0d", beats_checked, grants_seen,
             stalls_seen);
    $display("refusals %0d, request cycles with a settled cap count %0d", refusals_seen,
             settled_requests);
    $display("buffer: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("buffer unit test failed");
    end
    $finish;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end

    cycle            = 0;
    passed           = 0;
    failed           = 0;
    next_id          = 0;
    latency_min      = 1 << 30;
    latency_max      = 0;
    idle_latency_min = 1 << 30;
    idle_latency_max = 0;
    beats_checked    = 0;
    grants_seen      = 0;
    stalls_seen      = 0;
    refusals_seen    = 0;
    settled_requests = 0;
    running          = 1'b0;
    readers_paused   = 1'b0;
    expect_no_stall  = 1'b0;
    rst_n            = 1'b0;
    cfg              = '0;
    cfg.size_code    = CFG_SIZE_RESET;
    cfg.version      = CFG_VERSION_RESET;
    set_caps(int'(CFG_STREAM_CAP_RESET), int'(CFG_OUTPUT_CAP_RESET));
    clear_drives();
    model_reset();

    apply_reset(4);
    start_agents();
    check_all_slots("after reset");
    directed_truncation();
    directed_refusal();

    // Mixed traffic, default caps
    write_idle_percent = 20;
    read_idle_percent  = 20;
    truncate_percent   = 8;
    drop_percent       = 8;
    discard_percent    = 8;
    withdraw_percent   = 5;
    stream_span        = NUM_STREAMS;
    set_caps(int'(CFG_STREAM_CAP_RESET), int'(CFG_OUTPUT_CAP_RESET));
    run_phase("mixed", 12000);

    // Tight caps on a few streams
    stream_span = 6;
    set_caps(2, 5);
    run_phase("tight caps", 8000);

    // Readers held back until the pool runs dry
    stream_span = NUM_STREAMS;
    set_caps(NUM_SLOTS, NUM_SLOTS);
    readers_paused = 1'b1;
    running        = 1'b1;
    repeat (4000) @(negedge clk);
    check(allocated == NUM_SLOTS, $sformatf("pool exhaustion: %0d slots owned", allocated));
    readers_paused = 1'b0;
    run_phase("exhaustion", 2000);

    // Full rate, whole packets in order: no port may stall
    write_idle_percent = 0;
    read_idle_percent  = 0;
    truncate_percent   = 0;
    drop_percent       = 0;
    discard_percent    = 0;
    withdraw_percent   = 0;
    expect_no_stall    = 1'b1;
    run_phase("full rate", 8000);
    expect_no_stall    = 1'b0;

    // Caps lowered under traffic
    write_idle_percent = 10;
    read_idle_percent  = 10;
    truncate_percent   = 5;
    drop_percent       = 5;
    discard_percent    = 10;
    running            = 1'b1;
    repeat (3000) @(negedge clk);
    set_caps(1, 3);
    run_phase("caps lowered", 3000);

    // Reset in the middle of traffic
    set_caps(int'(CFG_STREAM_CAP_RESET), int'(CFG_OUTPUT_CAP_RESET));
    running = 1'b1;
    repeat (2500) @(negedge clk);
    running = 1'b0;
    disable fork;
    apply_reset(3);
    clear_drives();
    start_agents();
    check_all_slots("after reset under traffic");

    set_caps(int'(CFG_STREAM_CAP_RESET), int'(CFG_OUTPUT_CAP_RESET));
    run_phase("after reset", 6000);

    check(beats_checked > 10000, $sformatf("only %0d beats checked", beats_checked));
    check(refusals_seen > 100, $sformatf("only %0d refusals seen", refusals_seen));
    finish_test();
  end

endmodule
