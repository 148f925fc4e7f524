// =============================================================================
// cpr_dd_tb_pkg.sv : dedispersion testbench packets and stimulus reader
// =============================================================================

package cpr_dd_tb_pkg;

  import cpr_tb_pkg::beat_t;
  import cpr_tb_pkg::err_kind_e;
  import cpr_tb_pkg::ERR_NONE;
  import cpr_tb_pkg::ERR_CHECKSUM;
  import cpr_tb_pkg::ERR_VERSION;
  import cpr_tb_pkg::ERR_SIZE;
  import cpr_tb_pkg::ERR_TRUNCATE;
  import cpr_tb_pkg::ERR_OVERSIZE;
  import cpr_tb_pkg::ERR_KEEP;
  import cpr_tb_pkg::ERR_FILLBIT;
  import cpr_tb_pkg::PATTERN_BITS;
  import cpr_tb_pkg::apb_cmd_t;
  import cpr_tb_pkg::source_cmd_t;
  import cpr_tb_pkg::payload_word;
  import cpr_tb_pkg::header_sum;
  import cpr_tb_stim_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and registers
  // ---------------------------------------------------------------------------
  localparam int LANES = 8;
  localparam int BEAT_BYTES = 32;
  localparam int RECORD_BITS = 128;
  localparam logic [11:0] ADDR_RUN = 12'h004;
  localparam logic [11:0] ADDR_LAYOUT = 12'h008;
  localparam logic [11:0] ADDR_COMMAND = 12'h050;
  localparam logic [11:0] ADDR_TABLE_OP = 12'h084;
  localparam logic [31:0] RUN_RESET = 32'h0000_0102;
  localparam logic [31:0] LAYOUT_RESET = 32'h0000_0301;
  localparam logic [31:0] NOISE_KEY = 32'h5A5A_5A5A;
  localparam int AMP_DEFAULT = 100;
  localparam int AMP_MAX = 32_767;
  localparam int PULSE_LIMIT = 65_535;

  // Final register dump after the drain
  localparam int DUMP_READS = 27;
  localparam logic [11:0] DUMP_ADDR[DUMP_READS] = '{
      12'h100,
      12'h104,
      12'h108,
      12'h10C,
      12'h110,
      12'h114,
      12'h118,
      12'h11C,
      12'h120,
      12'h124,
      12'h128,
      12'h12C,
      12'h130,
      12'h134,
      12'h138,
      12'h13C,
      12'h140,
      12'h144,
      12'h148,
      12'h14C,
      12'h054,
      12'h070,
      12'h058,
      12'h05C,
      12'h060,
      12'h064,
      12'h068
  };

  // ---------------------------------------------------------------------------
  // Stimulus records
  // ---------------------------------------------------------------------------
  // size_error is the code of err=size:C, -1 for (run size + 1) mod 3
  typedef struct {
    int          start;
    int          index;
    int          source;
    int          group;
    int unsigned seq_number;
    int unsigned seed;
    int          amplitude;
    logic [7:0]  pulse_mask;
    int          pulse;
    logic        fill;
    err_kind_e   err;
    int          err_arg;
    int          size_error;
    logic [31:0] keep_mask;
    int          header_keep;
    int          pause_beat;
    int          pause_cycles;
    logic [1:0]  size;
    logic [7:0]  version;
    int          inputs_log2;
    int          channels_log2;
  } packet_cmd_t;

  typedef enum int {
    CANDIDATE_ON,
    CANDIDATE_OFF,
    CANDIDATE_RANDOM,
    CANDIDATE_PATTERN,
    CANDIDATE_SPELLS
  } candidate_mode_e;

  typedef struct {
    int                      start;
    candidate_mode_e         mode;
    int                      percent;
    int                      length;
    int unsigned             seed;
    logic [PATTERN_BITS-1:0] pattern;
    int                      pattern_length;
  } candidate_cmd_t;

  packet_cmd_t packets[$];
  candidate_cmd_t candidate_cmds[$];
  int drain_setting;
  int watchdog_setting;

  // ---------------------------------------------------------------------------
  // Payload
  // ---------------------------------------------------------------------------
  function automatic int payload_beats(logic [1:0] size);
    return (size == 2'd3) ? 32 : (8 << size);
  endfunction

  function automatic int payload_log2(logic [1:0] size);
    return (size == 2'd3) ? 5 : 3 + int'(size);
  endfunction

  // 16 random bits mapped onto -amplitude .. amplitude
  function automatic int sample_part(logic [15:0] bits, int amplitude);
    longint product;
    product = longint'(bits) * longint'(2 * amplitude + 1);
    return int'(product >>> 16) - amplitude;
  endfunction

  function automatic int clip16(int value);
    if (value > 32_767) return 32_767;
    if (value < -32_768) return -32_768;
    return value;
  endfunction

  function automatic int beat_channel(packet_cmd_t cmd, int beat);
    int shift;
    shift = payload_log2(cmd.size) - cmd.inputs_log2 - cmd.channels_log2;
    if (shift < 0) shift = 0;
    return (beat >> shift) & ((1 << cmd.channels_log2) - 1);
  endfunction

  // Payload beat b after the header
  function automatic beat_t payload_beat(packet_cmd_t cmd, int beat);
    beat_t        data;
    logic  [31:0] word;
    int           i;
    int           q;
    bit           pulsed;

    pulsed = (cmd.pulse != 0) && cmd.pulse_mask[beat_channel(cmd, beat)];
    for (int lane = 0; lane < LANES; lane++) begin
      word = payload_word(cmd.seed, 32'(LANES * beat + lane));
      i    = sample_part(word[15:0], cmd.amplitude);
      q    = sample_part(word[31:16], cmd.amplitude);
      if (pulsed) begin
        i = clip16(i + cmd.pulse);
        q = clip16(q + cmd.pulse);
      end
      data[32*lane+:32] = {16'(q), 16'(i)};
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Header
  // ---------------------------------------------------------------------------
  function automatic beat_t input_header(packet_cmd_t cmd);
    beat_t        header;
    logic  [ 1:0] size;
    logic  [15:0] checksum;

    for (int lane = 0; lane < LANES; lane++) begin
      header[32*lane+:32] = payload_word(cmd.seed ^ NOISE_KEY, 32'(lane));
    end

    size = cmd.size;
    if (cmd.err == ERR_SIZE) begin
      size = (cmd.size_error >= 0) ? 2'(cmd.size_error) : 2'((int'(cmd.size) + 1) % 3);
    end
    header[0+:8]   = (cmd.err == ERR_VERSION) ? cmd.version + 8'd1 : cmd.version;
    header[8+:4]   = 4'(cmd.source);
    header[16+:6]  = 6'(cmd.group);
    header[24+:2]  = size;
    header[32+:8]  = cmd.seq_number[31:24];
    header[40+:8]  = cmd.seq_number[23:16];
    header[48+:8]  = cmd.seq_number[15:8];
    header[56+:8]  = cmd.seq_number[7:0];
    header[64]     = cmd.fill;
    header[80+:16] = '0;

    checksum       = ~header_sum(header);
    if (cmd.err == ERR_CHECKSUM) checksum = checksum ^ 16'h0001;
    header[80+:8] = checksum[15:8];
    header[88+:8] = checksum[7:0];
    return header;
  endfunction

  // Framing of one packet for the shared source, whose payload lanes the
  // testbench replaces
  function automatic source_cmd_t engine_source(packet_cmd_t packet);
    source_cmd_t cmd;
    cmd.start        = packet.start;
    cmd.index        = packet.index;
    cmd.header       = input_header(packet);
    cmd.total_beats  = 1 + payload_beats(packet.size);
    cmd.keep_beat    = -1;
    cmd.keep_mask    = packet.keep_mask;
    cmd.header_keep  = packet.header_keep;
    cmd.pause_beat   = packet.pause_beat;
    cmd.pause_cycles = packet.pause_cycles;
    cmd.seed         = packet.seed;
    cmd.amplitude    = 16;
    case (packet.err)
      ERR_TRUNCATE: cmd.total_beats = 1 + packet.err_arg;
      ERR_OVERSIZE: cmd.total_beats = 1 + payload_beats(packet.size) + packet.err_arg;
      ERR_KEEP:     cmd.keep_beat = 1 + packet.err_arg;
      default:      ;
    endcase
    return cmd;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus file
  // ---------------------------------------------------------------------------
  function automatic int signed_number(string text, int limit);
    if (text.len() > 1 && text[0] == "-")
      return -int'(number(text.substr(1, text.len() - 1), 0, longint'(limit)));
    return int'(number(text, 0, longint'(limit)));
  endfunction

  function automatic packet_cmd_t packet_command(int start, int index, string tokens[$],
                                                 logic [31:0] run, logic [31:0] layout);
    packet_cmd_t    cmd;
    string          key;
    string          value;
    string          parts   [$];
    packet_fields_t common;
    int             payload;

    cmd.start         = start;
    cmd.index         = index;
    cmd.amplitude     = AMP_DEFAULT;
    cmd.pulse_mask    = '0;
    cmd.pulse         = 0;
    cmd.fill          = 1'b0;
    cmd.err           = ERR_NONE;
    cmd.err_arg       = 0;
    cmd.size_error    = -1;
    cmd.keep_mask     = '0;
    cmd.pause_beat    = -1;
    cmd.pause_cycles  = 0;
    cmd.size          = run[1:0];
    cmd.version       = run[15:8];
    cmd.inputs_log2   = int'(layout[2:0]);
    cmd.channels_log2 = int'(layout[10:8]);
    common            = no_fields();
    payload           = payload_beats(cmd.size);

    for (int i = 2; i < tokens.size(); i++) begin
      key_value(tokens[i], key, value);
      if (packet_field(key, value, common)) continue;
      case (key)
        "amp":   cmd.amplitude = int'(number(value, 0, longint'(AMP_MAX)));
        "fill":  cmd.fill = number(value, 0, 1) != 0;
        "pulse": begin
          fields(value, parts);
          if (parts.size() != 2) fail($sformatf("'%s' needs pulse=M:V", value));
          cmd.pulse_mask = 8'(number(parts[0], 1, 255));
          cmd.pulse      = signed_number(parts[1], PULSE_LIMIT);
        end
        "pause": begin
          fields(value, parts);
          if (parts.size() != 2) fail($sformatf("'%s' needs pause=K:N", value));
          cmd.pause_beat   = int'(number(parts[0], 0, 1024));
          cmd.pause_cycles = int'(number(parts[1], 0, 1_000_000));
          if (cmd.pause_cycles == 0) fail("pause of no cycles");
        end
        "err": begin
          fields(value, parts);
          cmd.err = error_kind(parts[0]);
          case (cmd.err)
            ERR_FILLBIT: fail("err=fillbit is a router fault");
            ERR_SIZE: begin
              if (parts.size() > 2) fail($sformatf("'%s' takes size or size:C", value));
              if (parts.size() == 2) cmd.size_error = int'(number(parts[1], 0, 3));
            end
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

    if (common.seen != '1) fail("pkt needs src, grp, seq and seed");
    cmd.source      = common.source;
    cmd.group       = common.group;
    cmd.seq_number  = common.seq_number;
    cmd.seed        = common.seed;
    cmd.header_keep = common.header_keep;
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

  // on, off, random:PCT:SEED, pattern:BITS or spells:PCT:LEN:SEED
  function automatic candidate_cmd_t candidate_command(int start, string mode);
    candidate_cmd_t cmd;
    string          parts[$];
    cmd = '{
        start: start,
        mode: CANDIDATE_ON,
        percent: 100,
        length: 1,
        seed: 0,
        pattern: '0,
        pattern_length: 0
    };
    fields(mode, parts);
    case (parts[0])
      "on":    if (parts.size() != 1) fail("'on' takes no argument");
      "off": begin
        if (parts.size() != 1) fail("'off' takes no argument");
        cmd.mode = CANDIDATE_OFF;
      end
      "random": begin
        if (parts.size() != 3) fail("random:PCT:SEED expected");
        cmd.mode    = CANDIDATE_RANDOM;
        cmd.percent = int'(number(parts[1], 0, 100));
        cmd.seed    = 32'(number(parts[2], 0, 64'hFFFF_FFFF));
      end
      "spells": begin
        if (parts.size() != 4) fail("spells:PCT:LEN:SEED expected");
        cmd.mode    = CANDIDATE_SPELLS;
        cmd.percent = int'(number(parts[1], 0, 1000));
        cmd.length  = int'(number(parts[2], 1, 1_000_000));
        cmd.seed    = 32'(number(parts[3], 0, 64'hFFFF_FFFF));
      end
      "pattern": begin
        if (parts.size() != 2 || parts[1].len() == 0 || parts[1].len() > PATTERN_BITS) begin
          fail($sformatf("pattern:BITS expected, 1 to %0d bits", PATTERN_BITS));
        end
        cmd.mode           = CANDIDATE_PATTERN;
        cmd.pattern_length = parts[1].len();
        for (int i = 0; i < parts[1].len(); i++) begin
          if (parts[1][i] != "0" && parts[1][i] != "1")
            fail($sformatf("bad pattern '%s'", parts[1]));
          cmd.pattern[i] = (parts[1][i] == "1");
        end
      end
      default: fail($sformatf("bad ready mode '%s'", mode));
    endcase
    return cmd;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value;
    value = old;
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  // Packets take RUN and LAYOUT as last written before them in file order,
  // whatever the engine answers, so they do not depend on the design
  function automatic void read_stimulus(string path);
    int                 fd;
    logic        [31:0] run;
    logic        [31:0] layout;
    string              line;
    string              tokens      [$];
    int                 start;
    int                 last_packet;
    int                 last_ready;
    apb_cmd_t           apb;
    packet_cmd_t        packet;

    begin_stimulus(path);
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "stimulus file '%s' cannot be opened", path);

    run              = RUN_RESET;
    layout           = LAYOUT_RESET;
    last_packet      = 0;
    last_ready       = 0;
    drain_setting    = -1;
    watchdog_setting = -1;

    while ($fgets(
        line, fd
    ) > 0) begin
      stim_line++;
      split(line, tokens);
      if (tokens.size() == 0) continue;
      if (tokens.size() < 2 || tokens[0].len() < 2 || tokens[0][0] != "@") begin
        fail("'@TIME COMMAND' expected");
      end
      start = int'(number(tokens[0].substr(1, tokens[0].len() - 1), 0, 64'h7FFF_FFFF));

      case (tokens[1])
        "apb_write", "apb_read": begin
          apb = apb_command(start, tokens, 64'h0FFF);
          cpr_tb_pkg::apb_cmds.push_back(apb);
          if (apb.write && apb.addr[11:0] == ADDR_RUN) run = merge(run, apb.data, apb.strb);
          if (apb.write && apb.addr[11:0] == ADDR_LAYOUT) begin
            layout = merge(layout, apb.data, apb.strb);
          end
        end

        "pkt": begin
          if (start < last_packet) fail("packets must not go back in time");
          last_packet = start;
          packet = packet_command(start, packets.size(), tokens, run, layout);
          packets.push_back(packet);
          cpr_tb_pkg::source_cmds[0].push_back(engine_source(packet));
        end

        "pace": begin
          expect_count(tokens, 3, 3);
          cpr_tb_pkg::ctrl_cmds.push_back(pace_control(start, tokens[2]));
        end

        "ready": begin
          expect_count(tokens, 3, 3);
          if (start < last_ready) fail("ready commands must not go back in time");
          last_ready = start;
          candidate_cmds.push_back(candidate_command(start, tokens[2]));
        end

        "reset": begin
          cpr_tb_pkg::ctrl_cmds.push_back(reset_control(start, tokens));
          run    = RUN_RESET;
          layout = LAYOUT_RESET;
        end

        "drain": begin
          expect_count(tokens, 3, 3);
          drain_setting = int'(number(tokens[2], 1, 100_000_000));
        end

        "watchdog": begin
          expect_count(tokens, 3, 3);
          watchdog_setting = int'(number(tokens[2], 1, 100_000_000));
        end

        "end": end_command(start, tokens);

        default: fail($sformatf("unknown command '%s'", tokens[1]));
      endcase
    end
    finish_stimulus(fd, packets.size());
    while (candidate_cmds.size() != 0 && candidate_cmds[$].start > cpr_tb_pkg::end_time) begin
      void'(candidate_cmds.pop_back());
    end
  endfunction

endpackage
