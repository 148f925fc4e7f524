// =============================================================================
// tb_fdw_weight.sv : weight path unit testbench, phase and rotor
// =============================================================================

module tb_fdw_weight;
  import cpr_fdw_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int WATCHDOG_CYCLES = 2_000;
  localparam int SETTLE_CYCLES = 8;
  localparam int REPORT_LIMIT = 20;
  // A weight pushed into the FIFO is seen at its output one cycle later
  localparam int LATENCY_LIMIT = WEIGHT_PATH_LATENCY + 1;
  localparam int STALL_READY_PERCENT = 60;

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  typedef enum int {
    MODE_SPACED,
    MODE_STREAM,
    MODE_STALL
  } mode_e;

  typedef struct {
    size_code_e    size;
    log2_t         antennas_log2;
    log2_t         channels_log2;
    channel_step_t step;
    mode_e         mode;
    int            first_entry;
    int            entries;
    int            first_packet;
    int            packets;
  } set_t;

  typedef struct {
    logic         copy;
    antenna_t     antenna;
    model_entry_t value;
  } entry_t;

  typedef struct {
    logic       copy;
    seq_t       seq;
    frequency_t frequency;
    bit         range_error;
    int         first_beat;
    int         beats;
  } packet_t;

  typedef struct {
    antenna_t antenna;
    channel_t channel;
    int       re;
    int       im;
  } beat_t;

  set_t    sets   [$];
  entry_t  entries[$];
  packet_t packets[$];
  beat_t   beats  [$];

  function automatic void read_vectors(string path);
    int      fd;
    int      line_number;
    string   line;
    string   kind;
    string   mode;
    int      count;
    longint  field       [7];
    set_t    set;
    entry_t  entry;
    packet_t packet;
    beat_t   beat;
    bit      ended;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "vector file '%s' cannot be opened", path);
    line_number = 0;
    ended = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      kind = "";
      if ($sscanf(line, "%s", kind) != 1 || kind[0] == "#") continue;
      if (ended) $fatal(1, "%s line %0d: text after end", path, line_number);
      case (kind)
        "set": begin
          count = $sscanf(line, "set %d %d %d %d %s", field[0], field[1], field[2], field[3], mode);
          if (count != 5) $fatal(1, "%s line %0d: bad set", path, line_number);
          set.size          = size_code_e'(field[0]);
          set.antennas_log2 = log2_t'(field[1]);
          set.channels_log2 = log2_t'(field[2]);
          set.step          = channel_step_t'(field[3]);
          case (mode)
            "spaced": set.mode = MODE_SPACED;
            "stream": set.mode = MODE_STREAM;
            "stall":  set.mode = MODE_STALL;
            default:  $fatal(1, "%s line %0d: bad mode '%s'", path, line_number, mode);
          endcase
          set.first_entry  = entries.size();
          set.entries      = 0;
          set.first_packet = packets.size();
          set.packets      = 0;
          sets.push_back(set);
        end
        "entry": begin
          count = $sscanf(
              line,
              "entry %d %d %d %d %d %d %d",
              field[0],
              field[1],
              field[2],
              field[3],
              field[4],
              field[5],
              field[6]
          );
          if (count != 7 || sets.size() == 0) begin
            $fatal(1, "%s line %0d: bad entry", path, line_number);
          end
          entry.copy                = field[0][0];
          entry.antenna             = antenna_t'(field[1]);
          entry.value.gain          = gain_t'(field[2]);
          entry.value.phase         = phase_t'(field[3]);
          entry.value.reference_seq = seq_t'(field[4]);
          entry.value.rate          = rate_t'(field[5]);
          entry.value.delay         = delay_t'(field[6]);
          entries.push_back(entry);
          sets[$].entries++;
        end
        "packet": begin
          count = $sscanf(line, "packet %d %d %d %d %d", field[0], field[1], field[2], field[3],
                          field[4]);
          if (count != 5 || sets.size() == 0) begin
            $fatal(1, "%s line %0d: bad packet", path, line_number);
          end
          packet.copy        = field[0][0];
          packet.seq         = seq_t'(field[1]);
          packet.frequency   = frequency_t'(field[2]);
          packet.range_error = field[4][0];
          packet.first_beat  = beats.size();
          packet.beats       = 0;
          packets.push_back(packet);
          sets[$].packets++;
        end
        "beat": begin
          count = $sscanf(line, "beat %d %d %d %d", field[0], field[1], field[2], field[3]);
          if (count != 4 || packets.size() == 0) begin
            $fatal(1, "%s line %0d: bad beat", path, line_number);
          end
          beat.antenna = antenna_t'(field[0]);
          beat.channel = channel_t'(field[1]);
          beat.re      = int'(field[2]);
          beat.im      = int'(field[3]);
          beats.push_back(beat);
          packets[$].beats++;
        end
        "end":   ended = 1;
        default: $fatal(1, "%s line %0d: unknown line '%s'", path, line_number, kind);
      endcase
    end
    $fclose(fd);
    if (!ended) $fatal(1, "%s: no end line", path);
    foreach (packets[i]) begin
      if (packets[i].beats != 0 && packets[i].beats != payload_beats(sets_of_packet(i).size)) begin
        $fatal(1, "%s: packet %0d has %0d beats", path, i, packets[i].beats);
      end
    end
    $display("vectors %s: %0d sets, %0d entries, %0d packets, %0d beats", path, sets.size(),
             entries.size(), packets.size(), beats.size());
  endfunction

  function automatic set_t sets_of_packet(int packet);
    foreach (sets[i]) begin
      if (packet >= sets[i].first_packet && packet < sets[i].first_packet + sets[i].packets) begin
        return sets[i];
      end
    end
    return sets[0];
  endfunction

  function automatic int payload_beats(size_code_e size);
    return 1 << payload_log2(size);
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset, results
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int   cycle;
  int   passed;
  int   failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) $display("FAIL cycle %0d: %s", cycle, text);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  config_t cfg;
  logic    range_error;

  cpr_fdw_beat_if beat_bus ();
  cpr_fdw_model_if model_bus ();
  cpr_fdw_phase_if phase_bus ();
  cpr_fdw_weight_if weight_bus ();

  cpr_fdw_phase u_phase (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .beat       (beat_bus),
      .model      (model_bus),
      .phase      (phase_bus),
      .range_error(range_error)
  );

  cpr_fdw_rotor u_rotor (
      .clk   (clk),
      .rst_n (rst_n),
      .phase (phase_bus),
      .weight(weight_bus)
  );

  // ---------------------------------------------------------------------------
  // Antenna model store, answering after MODEL_LATENCY cycles
  // ---------------------------------------------------------------------------
  typedef struct {
    logic     copy;
    antenna_t antenna;
  } read_t;

  // done closes a packet once its last read is made, by its last descriptor
  typedef struct {
    logic copy;
    int   reads;
    int   deadline;
  } done_t;

  model_entry_t store         [            2] [ANTENNAS];
  logic         answer_valid  [MODEL_LATENCY];
  model_entry_t answer_entry  [MODEL_LATENCY];
  read_t        expected_reads[            $];
  done_t        expected_dones[            $];
  int           reads_seen;

  initial reads_seen = 0;

  assign model_bus.entry_valid = answer_valid[MODEL_LATENCY-1];
  assign model_bus.entry       = answer_entry[MODEL_LATENCY-1];

  always @(posedge clk) begin
    read_t expected;
    done_t done;
    int    reads;

    if (!rst_n) begin
      foreach (answer_valid[i]) answer_valid[i] <= 1'b0;
    end else begin
      answer_valid[0] <= model_bus.read_valid;
      answer_entry[0] <= store[model_bus.read_copy][model_bus.read_antenna];
      for (int i = 1; i < MODEL_LATENCY; i++) begin
        answer_valid[i] <= answer_valid[i-1];
        answer_entry[i] <= answer_entry[i-1];
      end

      // One read for each antenna of a packet, in descriptor order
      reads = reads_seen;
      if (model_bus.read_valid === 1'b1) begin
        reads++;
        if (expected_reads.size() == 0) begin
          check(0, $sformatf(
                "model read of antenna %0d without a descriptor", model_bus.read_antenna));
        end else begin
          expected = expected_reads.pop_front();
          check(
              model_bus.read_copy === expected.copy && model_bus.read_antenna === expected.antenna,
              $sformatf(
              "model read copy %0d antenna %0d, expected copy %0d antenna %0d",
              model_bus.read_copy,
              model_bus.read_antenna,
              expected.copy,
              expected.antenna
              ));
        end
      end
      reads_seen <= reads;

      if (model_bus.done === 1'b1) begin
        if (expected_dones.size() == 0) begin
          check(0, "model done without a packet");
        end else begin
          done = expected_dones.pop_front();
          check(model_bus.done_copy === done.copy && reads >= done.reads && cycle <= done.deadline,
                $sformatf(
                "model done copy %0d after %0d reads, expected copy %0d after %0d reads by cycle %0d",
                model_bus.done_copy,
                reads,
                done.copy,
                done.reads,
                done.deadline
                ));
        end
      end else if (model_bus.done !== 1'b0) begin
        check(0, "model done unknown");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Weights in descriptor order
  // ---------------------------------------------------------------------------
  typedef struct {
    int beat;
    int issued;
    bit timed;
  } pending_t;

  pending_t        pending_weights[$];
  int              reads_planned;
  logic     [31:0] ready_state;
  bit              stall_mode;
  int              range_count;
  int              quiet_cycles;
  int              latency_max;

  initial begin
    ready_state   = 32'h1;
    reads_planned = 0;
    stall_mode    = 0;
    range_count  = 0;
    latency_max  = 0;
    quiet_cycles = 0;
  end

  always @(posedge clk) begin
    pending_t expected;
    beat_t    beat;
    int       latency;

    if (rst_n) begin
      if (range_error === 1'b1) range_count <= range_count + 1;
      if (weight_bus.valid === 1'b1 && weight_bus.ready === 1'b1) begin
        quiet_cycles <= 0;
        if (pending_weights.size() == 0) begin
          check(0, "weight without a descriptor");
        end else begin
          expected = pending_weights.pop_front();
          beat     = beats[expected.beat];
          check(int'(weight_bus.weight.re) == beat.re && int'(weight_bus.weight.im) == beat.im,
                $sformatf(
                "beat %0d antenna %0d channel %0d: weight (%0d, %0d), expected (%0d, %0d)",
                expected.beat,
                beat.antenna,
                beat.channel,
                weight_bus.weight.re,
                weight_bus.weight.im,
                beat.re,
                beat.im
                ));
          latency = cycle - expected.issued;
          if (expected.timed) begin
            if (latency > latency_max) latency_max <= latency;
            check(latency <= LATENCY_LIMIT, $sformatf(
                  "beat %0d: weight %0d cycles after its descriptor, limit %0d",
                  expected.beat,
                  latency,
                  LATENCY_LIMIT
                  ));
          end
        end
      end else begin
        quiet_cycles <= quiet_cycles + 1;
      end
    end

    ready_state = ready_state ^ (ready_state << 13);
    ready_state = ready_state ^ (ready_state >> 17);
    ready_state = ready_state ^ (ready_state << 5);
    weight_bus.ready <= !stall_mode || (ready_state % 100) < STALL_READY_PERCENT;
  end

  // ---------------------------------------------------------------------------
  // Descriptor driver
  // ---------------------------------------------------------------------------
  // Descriptors change at the falling edge, because Verilator can sample an
  // assertion after a value driven from a task at the same rising edge.
  task automatic finish();
    $display("fdw_weight: descriptor to weight in up to %0d cycles, limit %0d", latency_max,
             LATENCY_LIMIT);
    $display("fdw_weight: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("weight path unit test failed");
    $finish;
  endtask

  // Every weight out and no model read due, or the watchdog fails the run
  task automatic wait_idle();
    while (pending_weights.size() != 0 || expected_reads.size() != 0 ||
           expected_dones.size() != 0 || quiet_cycles < SETTLE_CYCLES) begin
      @(negedge clk);
      if (quiet_cycles > WATCHDOG_CYCLES) begin
        check(0, $sformatf(
              "watchdog: %0d weights, %0d model reads and %0d done still due",
              pending_weights.size(),
              expected_reads.size(),
              expected_dones.size()
              ));
        finish();
      end
    end
  endtask

  task automatic load_set(set_t set);
    entry_t entry;
    cfg.size          = set.size;
    cfg.antennas_log2 = set.antennas_log2;
    cfg.channels_log2 = set.channels_log2;
    cfg.channel_step  = set.step;
    for (int i = 0; i < set.entries; i++) begin
      entry = entries[set.first_entry+i];
      store[entry.copy][entry.antenna] = entry.value;
    end
    stall_mode = (set.mode == MODE_STALL);
  endtask

  task automatic send_packet(int index, bit timed);
    packet_t  packet;
    beat_t    beat;
    read_t    read;
    antenna_t last_antenna;
    done_t    done;

    packet = packets[index];
    done.copy = packet.copy;
    done.reads = reads_planned;

    for (int b = 0; b < packet.beats; b++) begin
      // The ingress bounds the weights in flight by the FIFO depth
      while (pending_weights.size() >= WEIGHT_FIFO_DEPTH) begin
        beat_bus.valid = 1'b0;
        @(negedge clk);
      end
      beat                 = beats[packet.first_beat+b];
      beat_bus.valid       = 1'b1;
      beat_bus.first       = (b == 0);
      beat_bus.last        = (b == packet.beats - 1);
      beat_bus.new_antenna = (b == 0) || (beat.antenna != last_antenna);
      beat_bus.antenna     = beat.antenna;
      beat_bus.channel     = beat.channel;
      beat_bus.seq         = packet.seq;
      beat_bus.copy        = packet.copy;
      beat_bus.frequency   = packet.frequency;
      if (b == 0 || beat.antenna != last_antenna) begin
        read.copy    = packet.copy;
        read.antenna = beat.antenna;
        expected_reads.push_back(read);
        reads_planned++;
      end
      pending_weights.push_back('{beat: packet.first_beat + b, issued: cycle, timed: timed});
      last_antenna = beat.antenna;
      if (b == packet.beats - 1) begin
        done.reads    = reads_planned;
        done.deadline = cycle + MODEL_LATENCY;
        expected_dones.push_back(done);
      end
      @(negedge clk);
    end
    beat_bus.valid = 1'b0;
  endtask

  initial begin
    string path;
    set_t  set;
    bit    any_range;
    int    range_before;
    bit    range_seen;

    passed               = 0;
    failed               = 0;
    rst_n                = 1'b0;
    cfg                  = '0;
    cfg.size             = SIZE_256;
    beat_bus.valid       = 1'b0;
    beat_bus.first       = 1'b0;
    beat_bus.last        = 1'b0;
    beat_bus.new_antenna = 1'b0;
    beat_bus.antenna     = '0;
    beat_bus.channel     = '0;
    beat_bus.seq         = '0;
    beat_bus.copy        = 1'b0;
    beat_bus.frequency   = '0;
    foreach (store[c, a]) store[c][a] = '0;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "+vectors=FILE is required");
    read_vectors(path);

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    foreach (sets[s]) begin
      set = sets[s];
      wait_idle();
      load_set(set);
      @(negedge clk);
      range_before = range_count;
      any_range    = 0;
      for (int p = 0; p < set.packets; p++) begin
        any_range = any_range || packets[set.first_packet+p].range_error;
        if (set.mode == MODE_SPACED) begin
          range_before = range_count;
          send_packet(set.first_packet + p, 1);
          wait_idle();
          range_seen = (range_count != range_before);
          check(range_seen == packets[set.first_packet+p].range_error, $sformatf(
                "packet %0d: range error %0d, expected %0d",
                set.first_packet + p,
                range_seen,
                packets[set.first_packet+p].range_error
                ));
        end else begin
          send_packet(set.first_packet + p, set.mode == MODE_STREAM);
        end
      end
      if (set.mode != MODE_SPACED) begin
        wait_idle();
        if (!any_range) begin
          check(range_count == range_before, $sformatf(
                "set %0d: range error without a packet out of range", s));
        end
      end
    end
    wait_idle();
    check(passed != 0, "no check ran");
    finish();
  end

endmodule
