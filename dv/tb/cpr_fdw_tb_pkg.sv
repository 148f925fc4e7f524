// =============================================================================
// cpr_fdw_tb_pkg.sv : engine testbench records, packets and stimulus reader
// =============================================================================

package cpr_fdw_tb_pkg;

  import cpr_tb_pkg::beat_t;
  import cpr_tb_pkg::apb_cmd_t;
  import cpr_tb_pkg::ready_mode_e;
  import cpr_tb_pkg::READY_ON;
  import cpr_tb_pkg::READY_OFF;
  import cpr_tb_pkg::READY_RANDOM;
  import cpr_tb_pkg::READY_PATTERN;
  import cpr_tb_pkg::payload_word;
  import cpr_tb_pkg::header_sum;
  import cpr_tb_stim_pkg::fail;
  import cpr_tb_stim_pkg::split;
  import cpr_tb_stim_pkg::number;
  import cpr_tb_stim_pkg::thousandths;
  import cpr_tb_stim_pkg::key_value;
  import cpr_tb_stim_pkg::fields;
  import cpr_tb_stim_pkg::expect_count;

  // ---------------------------------------------------------------------------
  // Sizes and registers
  // ---------------------------------------------------------------------------
  localparam int BEAT_BYTES = 32;
  localparam int LANES = 8;
  localparam int PATTERN_MAX = 1024;
  localparam logic [11:0] ADDR_RUN = 12'h004;
  localparam logic [11:0] ADDR_COMMAND = 12'h024;
  localparam logic [11:0] ADDR_TABLE_OP = 12'h084;
  localparam logic [31:0] RUN_RESET = 32'h0000_0102;
  localparam logic [31:0] NOISE_KEY = 32'h5A5A_5A5A;

  // ---------------------------------------------------------------------------
  // Stimulus records
  // ---------------------------------------------------------------------------
  typedef enum int {
    ERR_NONE,
    ERR_CHECKSUM,
    ERR_VERSION,
    ERR_SIZE,
    ERR_TRUNCATE,
    ERR_OVERSIZE,
    ERR_KEEP
  } err_kind_e;

  // flags is -1 when the header byte carries noise, header_keep -1 for none
  typedef struct {
    int          start;
    int          index;
    int          source;
    int          group;
    int unsigned seq_number;
    int unsigned seed;
    int          flags;
    int          amplitude;
    err_kind_e   err;
    int          err_arg;
    logic [31:0] keep_mask;
    int          header_keep;
    int          pause_beat;
    int          pause_cycles;
    logic [1:0]  size;
    logic [7:0]  version;
  } packet_cmd_t;

  typedef enum int {
    CTRL_PACE,
    CTRL_GAPS,
    CTRL_READY,
    CTRL_RESET
  } ctrl_kind_e;

  // Pace rate 0 stands for full speed. A pattern holds its first bit in bit 0.
  typedef struct {
    int                     start;
    ctrl_kind_e             kind;
    int                     rate;
    ready_mode_e            ready;
    int                     percent;
    int unsigned            seed;
    logic [PATTERN_MAX-1:0] pattern;
    int                     pattern_length;
    int                     cycles;
  } ctrl_cmd_t;

  packet_cmd_t packet_cmds[$];
  ctrl_cmd_t ctrl_cmds[$];
  int end_time;

  // ---------------------------------------------------------------------------
  // Packet contents
  // ---------------------------------------------------------------------------
  function automatic int payload_beats(logic [1:0] size);
    return (size == 2'd3) ? 32 : (8 << size);
  endfunction

  // Each 16-bit part keeps its low bits, sign-extended
  function automatic logic [15:0] limit_part(logic [15:0] part, int amplitude);
    logic [15:0] value;
    value = part;
    for (int b = amplitude; b < 16; b++) value[b] = part[amplitude-1];
    return value;
  endfunction

  function automatic beat_t payload_beat(packet_cmd_t cmd, int beat);
    beat_t        data;
    logic  [31:0] word;
    for (int lane = 0; lane < LANES; lane++) begin
      word = payload_word(cmd.seed, 32'(beat * LANES + lane));
      if (cmd.amplitude < 16) begin
        word = {limit_part(word[31:16], cmd.amplitude), limit_part(word[15:0], cmd.amplitude)};
      end
      data[32*lane+:32] = word;
    end
    return data;
  endfunction

  function automatic beat_t input_header(packet_cmd_t cmd);
    beat_t        header;
    logic  [ 1:0] size;
    logic  [15:0] checksum;

    for (int lane = 0; lane < LANES; lane++) begin
      header[32*lane+:32] = payload_word(cmd.seed ^ NOISE_KEY, 32'(lane));
    end

    size = cmd.size;
    if (cmd.err == ERR_SIZE) size = 2'((int'(cmd.size) + 1) % 3);
    header[0+:8]  = (cmd.err == ERR_VERSION) ? cmd.version + 8'd1 : cmd.version;
    header[8+:4]  = 4'(cmd.source);
    header[16+:6] = 6'(cmd.group);
    header[24+:2] = size;
    header[32+:8] = cmd.seq_number[31:24];
    header[40+:8] = cmd.seq_number[23:16];
    header[48+:8] = cmd.seq_number[15:8];
    header[56+:8] = cmd.seq_number[7:0];
    if (cmd.flags >= 0) header[64+:8] = 8'(cmd.flags);
    header[80+:16] = '0;

    checksum = ~header_sum(header);
    if (cmd.err == ERR_CHECKSUM) checksum = checksum ^ 16'h0001;
    header[80+:8] = checksum[15:8];
    header[88+:8] = checksum[7:0];
    return header;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus file
  // ---------------------------------------------------------------------------
  function automatic packet_cmd_t packet_command(int start, int index, string tokens[$],
                                                 logic [1:0] size, logic [7:0] version);
    packet_cmd_t       cmd;
    string             key;
    string             value;
    string             parts   [$];
    bit          [3:0] seen;
    int                payload;

    cmd.start       = start;
    cmd.index       = index;
    cmd.flags       = -1;
    cmd.amplitude   = 16;
    cmd.err         = ERR_NONE;
    cmd.err_arg     = 0;
    cmd.keep_mask   = '0;
    cmd.header_keep = -1;
    cmd.pause_beat  = -1;
    cmd.pause_cycles = 0;
    cmd.size        = size;
    cmd.version     = version;
    seen            = '0;
    payload         = payload_beats(size);

    for (int i = 2; i < tokens.size(); i++) begin
      key_value(tokens[i], key, value);
      case (key)
        "src": begin
          cmd.source = int'(number(value, 0, 15));
          seen[0] = 1;
        end
        "grp": begin
          cmd.group = int'(number(value, 0, 63));
          seen[1]   = 1;
        end
        "seq": begin
          cmd.seq_number = 32'(number(value, 0, 64'hFFFF_FFFF));
          seen[2] = 1;
        end
        "seed": begin
          cmd.seed = 32'(number(value, 0, 64'hFFFF_FFFF));
          seen[3]  = 1;
        end
        "flags": cmd.flags = int'(number(value, 0, 255));
        "amp": begin
          cmd.amplitude = int'(number(value, 0, 16));
          if (cmd.amplitude == 0) fail("amp=0");
        end
        "hkeep": cmd.header_keep = int'(number(value, 0, 31));
        "pause": begin
          fields(value, parts);
          if (parts.size() != 2) fail($sformatf("'%s' needs pause=K:N", value));
          cmd.pause_beat   = int'(number(parts[0], 0, 1024));
          cmd.pause_cycles = int'(number(parts[1], 0, 1_000_000));
          if (cmd.pause_cycles == 0) fail("pause of no cycles");
        end
        "err": begin
          fields(value, parts);
          case (parts[0])
            "checksum": cmd.err = ERR_CHECKSUM;
            "version":  cmd.err = ERR_VERSION;
            "size":     cmd.err = ERR_SIZE;
            "truncate": cmd.err = ERR_TRUNCATE;
            "oversize": cmd.err = ERR_OVERSIZE;
            "keep":     cmd.err = ERR_KEEP;
            default:    fail($sformatf("unknown error kind '%s'", value));
          endcase
          case (cmd.err)
            ERR_TRUNCATE, ERR_OVERSIZE: begin
              if (parts.size() != 2) fail($sformatf("'%s' needs one argument", value));
              cmd.err_arg = int'(number(parts[1], 0, 1024));
            end
            ERR_KEEP: begin
              if (parts.size() != 3) fail($sformatf("'%s' needs keep:K:M", value));
              cmd.err_arg   = int'(number(parts[1], 0, 1024));
              cmd.keep_mask = 32'(number(parts[2], 1, 64'hFFFF_FFFF));
            end
            default: if (parts.size() != 1) fail($sformatf("'%s' takes no argument", value));
          endcase
        end
        default: fail($sformatf("unknown packet field '%s'", key));
      endcase
    end

    if (seen != '1) fail("pkt needs src, grp, seq and seed");
    if (cmd.err == ERR_TRUNCATE && cmd.err_arg >= payload) begin
      fail($sformatf("truncate:%0d needs a payload of more than %0d beats", cmd.err_arg, cmd.err_arg
           ));
    end
    if (cmd.err == ERR_OVERSIZE && cmd.err_arg == 0) fail("oversize:0");
    if (cmd.pause_beat >= payload) begin
      fail($sformatf("pause:%0d is past the payload of %0d beats", cmd.pause_beat, payload));
    end
    if (cmd.err == ERR_KEEP && cmd.err_arg >= payload) begin
      fail($sformatf("keep:%0d is past the payload of %0d beats", cmd.err_arg, payload));
    end
    return cmd;
  endfunction

  function automatic ctrl_cmd_t new_control(int start, ctrl_kind_e kind);
    ctrl_cmd_t ctrl;
    ctrl.start          = start;
    ctrl.kind           = kind;
    ctrl.rate           = 0;
    ctrl.ready          = READY_ON;
    ctrl.percent        = 100;
    ctrl.seed           = 0;
    ctrl.pattern        = '0;
    ctrl.pattern_length = 0;
    ctrl.cycles         = 0;
    return ctrl;
  endfunction

  // Packets take the size and version of the last RUN write before them in
  // file order, whatever the engine answers, so they do not depend on the
  // design.
  function automatic void read_stimulus(string path);
    int              fd;
    logic      [1:0] run_size;
    logic      [7:0] run_version;
    string           line;
    string           tokens      [$];
    string           parts       [$];
    string           key;
    string           value;
    int              start;
    int              position;
    int              packets;
    int              dropped;
    bit              ended;
    int              last_packet;
    int              last_apb;
    apb_cmd_t        apb;
    ctrl_cmd_t       ctrl;
    ctrl_cmd_t       sorted      [$];

    cpr_tb_stim_pkg::stim_path = path;
    cpr_tb_stim_pkg::stim_line = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "stimulus file '%s' cannot be opened", path);

    packets     = 0;
    run_size    = RUN_RESET[1:0];
    run_version = RUN_RESET[15:8];
    ended       = 0;
    end_time    = 0;
    last_apb    = 0;
    last_packet = 0;

    while ($fgets(
        line, fd
    ) > 0) begin
      cpr_tb_stim_pkg::stim_line++;
      split(line, tokens);
      if (tokens.size() == 0) continue;
      if (tokens.size() < 2 || tokens[0].len() < 2 || tokens[0][0] != "@") begin
        fail("'@TIME COMMAND' expected");
      end
      start = int'(number(tokens[0].substr(1, tokens[0].len() - 1), 0, 64'h7FFF_FFFF));

      case (tokens[1])
        "apb_write", "apb_read": begin
          apb.start = start;
          apb.write = (tokens[1] == "apb_write");
          apb.strb  = apb.write ? 4'hF : 4'h0;
          apb.data  = '0;
          if (apb.write) begin
            expect_count(tokens, 4, 5);
            apb.data = 32'(number(tokens[3], 1, 64'hFFFF_FFFF));
            if (tokens.size() == 5) begin
              key_value(tokens[4], key, value);
              if (key != "strb") fail($sformatf("unknown write field '%s'", key));
              apb.strb = 4'(number(value, 1, 15));
            end
          end else begin
            expect_count(tokens, 3, 3);
          end
          apb.addr = 14'(number(tokens[2], 1, 16'h0FFF));
          if (start < last_apb) fail("APB commands must not go back in time");
          last_apb = start;
          cpr_tb_pkg::apb_cmds.push_back(apb);
          if (apb.write && apb.addr[11:0] == ADDR_RUN) begin
            if (apb.strb[0]) run_size = apb.data[1:0];
            if (apb.strb[1]) run_version = apb.data[15:8];
          end
        end

        "pkt": begin
          if (start < last_packet) fail("packets must not go back in time");
          last_packet = start;
          packet_cmds.push_back(packet_command(start, packets, tokens, run_size, run_version));
          packets++;
        end

        "pace": begin
          expect_count(tokens, 3, 3);
          ctrl = new_control(start, CTRL_PACE);
          fields(tokens[2], parts);
          if (parts[0] == "gaps") begin
            if (parts.size() != 3) fail("gaps:PCT:SEED expected");
            ctrl.kind    = CTRL_GAPS;
            ctrl.percent = int'(number(parts[1], 0, 99));
            ctrl.seed    = 32'(number(parts[2], 0, 64'hFFFF_FFFF));
          end else if (tokens[2] != "full") begin
            if (parts.size() != 2 || parts[0] != "rate") begin
              fail($sformatf("bad pace '%s'", tokens[2]));
            end
            ctrl.rate = thousandths(parts[1]);
            if (ctrl.rate == 0) fail("pace rate 0");
          end
          ctrl_cmds.push_back(ctrl);
        end

        "ready": begin
          expect_count(tokens, 3, 3);
          ctrl = new_control(start, CTRL_READY);
          fields(tokens[2], parts);
          case (parts[0])
            "on":    if (parts.size() != 1) fail("'on' takes no argument");
            "off": begin
              if (parts.size() != 1) fail("'off' takes no argument");
              ctrl.ready = READY_OFF;
            end
            "random": begin
              if (parts.size() != 3) fail("random:PCT:SEED expected");
              ctrl.ready   = READY_RANDOM;
              ctrl.percent = int'(number(parts[1], 0, 100));
              ctrl.seed    = 32'(number(parts[2], 0, 64'hFFFF_FFFF));
            end
            "pattern": begin
              if (parts.size() != 2 || parts[1].len() == 0 || parts[1].len() > PATTERN_MAX) begin
                fail($sformatf("pattern:BITS expected, 1 to %0d bits", PATTERN_MAX));
              end
              ctrl.ready          = READY_PATTERN;
              ctrl.pattern_length = parts[1].len();
              for (int i = 0; i < parts[1].len(); i++) begin
                if (parts[1][i] != "0" && parts[1][i] != "1") begin
                  fail($sformatf("bad pattern '%s'", parts[1]));
                end
                ctrl.pattern[i] = (parts[1][i] == "1");
              end
            end
            default: fail($sformatf("bad ready mode '%s'", tokens[2]));
          endcase
          ctrl_cmds.push_back(ctrl);
        end

        "reset": begin
          expect_count(tokens, 3, 3);
          ctrl = new_control(start, CTRL_RESET);
          ctrl.cycles = int'(number(tokens[2], 0, 1_000_000));
          if (ctrl.cycles == 0) fail("reset of 0 cycles");
          ctrl_cmds.push_back(ctrl);
          run_size    = RUN_RESET[1:0];
          run_version = RUN_RESET[15:8];
        end

        "end": begin
          expect_count(tokens, 2, 2);
          if (!ended || start < end_time) end_time = start;
          ended = 1;
        end

        default: fail($sformatf("unknown command '%s'", tokens[1]));
      endcase
    end
    $fclose(fd);

    if (!ended) begin
      cpr_tb_stim_pkg::stim_line = 0;
      fail("no end command");
    end

    // Nothing after end is issued
    dropped = 0;
    while (packet_cmds.size() != 0 && packet_cmds[$].start > end_time) begin
      void'(packet_cmds.pop_back());
      dropped++;
    end
    while (cpr_tb_pkg::apb_cmds.size() != 0 && cpr_tb_pkg::apb_cmds[$].start > end_time) begin
      void'(cpr_tb_pkg::apb_cmds.pop_back());
      dropped++;
    end

    // Controls in time order, file order within a cycle
    foreach (ctrl_cmds[i]) begin
      if (ctrl_cmds[i].start > end_time) begin
        dropped++;
        continue;
      end
      position = sorted.size();
      while (position > 0 && sorted[position-1].start > ctrl_cmds[i].start) position--;
      sorted.insert(position, ctrl_cmds[i]);
    end
    ctrl_cmds = sorted;

    $display("stimulus %s: %0d packets, %0d APB transfers, %0d controls, end at %0d%s", path,
             packets, cpr_tb_pkg::apb_cmds.size(), ctrl_cmds.size(), end_time,
             (dropped != 0) ? $sformatf(", %0d commands after end not issued", dropped) : "");
  endfunction

endpackage
