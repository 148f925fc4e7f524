// =============================================================================
// cpr_tb_stim_pkg.sv : stimulus file reader
// =============================================================================

package cpr_tb_stim_pkg;

  import cpr_tb_pkg::*;

  localparam longint LAST_PORT = longint'(PORTS) - 1;

  string stim_path;
  int stim_line;

  function automatic void fail(string text);
    $fatal(1, "stimulus %s line %0d: %s", stim_path, stim_line, text);
  endfunction

  // ---------------------------------------------------------------------------
  // Tokens and numbers
  // ---------------------------------------------------------------------------
  function automatic void split(string line, ref string tokens[$]);
    int  first;
    int  stop;
    byte c;
    tokens.delete();
    first = -1;
    stop  = line.len();
    for (int i = 0; i <= line.len(); i++) begin
      c = (i < line.len()) ? line[i] : 8'h20;
      if (c == "#") stop = i;
      if (i >= stop || c inside {8'h09, 8'h0A, 8'h0D}) c = 8'h20;
      if (c == 8'h20) begin
        if (first >= 0) tokens.push_back(line.substr(first, i - 1));
        first = -1;
      end else if (first < 0) begin
        first = i;
      end
    end
  endfunction

  function automatic int digit_value(byte c);
    if (c >= "0" && c <= "9") return int'(c) - int'("0");
    if (c >= "a" && c <= "f") return int'(c) - int'("a") + 10;
    if (c >= "A" && c <= "F") return int'(c) - int'("A") + 10;
    return 99;
  endfunction

  // Decimal, or hexadecimal with 0x; hex_only reads bare digits as hexadecimal
  function automatic longint number(string text, bit hex_only, longint limit);
    longint value;
    int     base;
    int     first;
    int     digit;
    base  = hex_only ? 16 : 10;
    first = 0;
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) begin
      base  = 16;
      first = 2;
    end
    if (text.len() <= first) begin
      fail($sformatf("number expected, found '%s'", text));
    end
    value = 0;
    for (int i = first; i < text.len(); i++) begin
      digit = digit_value(text[i]);
      if (digit >= base) begin
        fail($sformatf("bad number '%s'", text));
      end
      value = value * base + longint'(digit);
      if (value > limit) begin
        fail($sformatf("'%s' is above %0d", text, limit));
      end
    end
    return value;
  endfunction

  // Rate in Gb/s with up to three decimals, returned in thousandths
  function automatic int thousandths(string text);
    int value;
    int decimals;
    bit point;
    value    = 0;
    decimals = 0;
    point    = 0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == "." && !point) begin
        point = 1;
      end else if (text[i] >= "0" && text[i] <= "9" && decimals < 3) begin
        value = value * 10 + int'(text[i]) - int'("0");
        if (point) decimals++;
        if (value > 100_000_000) fail($sformatf("rate '%s' too large", text));
      end else begin
        fail($sformatf("bad rate '%s'", text));
      end
    end
    for (int i = decimals; i < 3; i++) begin
      value = value * 10;
    end
    return value;
  endfunction

  function automatic void key_value(string token, output string key, output string value);
    for (int i = 0; i < token.len(); i++) begin
      if (token[i] == "=") begin
        key   = token.substr(0, i - 1);
        value = (i + 1 < token.len()) ? token.substr(i + 1, token.len() - 1) : "";
        return;
      end
    end
    fail($sformatf("key=value expected, found '%s'", token));
  endfunction

  // Splits "a:b:c" into fields
  function automatic void fields(string text, ref string parts[$]);
    int first;
    parts.delete();
    first = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ":") begin
        parts.push_back((i > first) ? text.substr(first, i - 1) : "");
        first = i + 1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  function automatic void expect_count(string tokens[$], int low, int high);
    if (tokens.size() < low || tokens.size() > high) begin
      fail($sformatf("'%s' takes %0d to %0d words", tokens[1], low - 2, high - 2));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Packet fields common to both testbenches
  // ---------------------------------------------------------------------------
  typedef struct {
    int          source;
    int          group;
    int unsigned seq_number;
    int unsigned seed;
    int          header_keep;
    bit [3:0]    seen;
  } packet_fields_t;

  function automatic packet_fields_t no_fields();
    return '{source: 0, group: 0, seq_number: 0, seed: 0, header_keep: -1, seen: '0};
  endfunction

  // src, grp, seq, seed and hkeep, and 0 for any other key
  function automatic bit packet_field(string key, string value, inout packet_fields_t common);
    case (key)
      "src": begin
        common.source  = int'(number(value, 0, 15));
        common.seen[0] = 1;
      end
      "grp": begin
        common.group   = int'(number(value, 0, 63));
        common.seen[1] = 1;
      end
      "seq": begin
        common.seq_number = 32'(number(value, 0, 64'hFFFF_FFFF));
        common.seen[2]    = 1;
      end
      "seed": begin
        common.seed    = 32'(number(value, 0, 64'hFFFF_FFFF));
        common.seen[3] = 1;
      end
      "hkeep": common.header_keep = int'(number(value, 0, 31));
      default: return 0;
    endcase
    return 1;
  endfunction

  function automatic err_kind_e error_kind(string name);
    case (name)
      "checksum": return ERR_CHECKSUM;
      "version":  return ERR_VERSION;
      "size":     return ERR_SIZE;
      "fillbit":  return ERR_FILLBIT;
      "truncate": return ERR_TRUNCATE;
      "oversize": return ERR_OVERSIZE;
      "keep":     return ERR_KEEP;
      default:    fail($sformatf("unknown error kind '%s'", name));
    endcase
    return ERR_NONE;
  endfunction

  function automatic packet_cmd_t packet_command(int start, int index, string tokens[$]);
    packet_cmd_t    cmd;
    packet_fields_t common;
    string          key;
    string          value;
    string          parts      [$];
    bit             flags_seen;

    cmd.start    = start;
    cmd.index    = index;
    cmd.err      = ERR_NONE;
    cmd.err_arg  = 0;
    cmd.reserved = '0;
    common       = no_fields();
    flags_seen   = 0;

    for (int i = 3; i < tokens.size(); i++) begin
      key_value(tokens[i], key, value);
      if (packet_field(key, value, common)) continue;
      case (key)
        "flags": begin
          cmd.flags  = int'(number(value, 0, 127));
          flags_seen = 1;
        end
        "rsv": begin
          cmd.reserved = 24'(number(value, 0, 64'hFF_FFFF));
          if ((cmd.reserved & ~RESERVED_MASK) != '0) begin
            fail($sformatf("rsv=%s sets bits outside the reserved bits %06h", value, RESERVED_MASK
                 ));
          end
        end
        "err": begin
          fields(value, parts);
          cmd.err = error_kind(parts[0]);
          if (cmd.err inside {ERR_TRUNCATE, ERR_OVERSIZE, ERR_KEEP}) begin
            if (parts.size() != 2) fail($sformatf("'%s' needs one argument", value));
            cmd.err_arg = int'(number(parts[1], 0, 1024));
          end else if (parts.size() != 1) begin
            fail($sformatf("'%s' takes no argument", value));
          end
        end
        default: fail($sformatf("unknown packet field '%s'", key));
      endcase
    end

    if (common.seen != '1 || !flags_seen) begin
      fail("pkt needs src, grp, seq, flags and seed");
    end
    cmd.source      = common.source;
    cmd.group       = common.group;
    cmd.seq_number  = common.seq_number;
    cmd.seed        = common.seed;
    cmd.header_keep = common.header_keep;
    return cmd;
  endfunction

  function automatic ctrl_cmd_t idle_control(int start, ctrl_kind_e kind);
    return
    '{
        start: start,
        kind: kind,
        port: 0,
        rate: 0,
        ready: READY_ON,
        percent: 100,
        seed: 0,
        pattern: '0,
        pattern_length: 0,
        cycles: 0
    }
    ;
  endfunction

  // ---------------------------------------------------------------------------
  // Commands shared by both testbenches
  // ---------------------------------------------------------------------------
  int last_apb;
  bit ended;

  function automatic void begin_stimulus(string path);
    stim_path = path;
    stim_line = 0;
    last_apb  = 0;
    ended     = 0;
    end_time  = 0;
  endfunction

  // apb_write ADDR DATA [strb=S] and apb_read ADDR, from tokens[2]
  function automatic apb_cmd_t apb_command(int start, string tokens[$], longint addr_limit);
    apb_cmd_t apb;
    string    key;
    string    value;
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
    apb.addr = 14'(number(tokens[2], 1, addr_limit));
    if (start < last_apb) fail("APB commands must not go back in time");
    last_apb = start;
    return apb;
  endfunction

  // full, rate:GBPS or gaps:PCT:SEED
  function automatic ctrl_cmd_t pace_control(int start, string mode);
    ctrl_cmd_t ctrl;
    string     parts[$];
    ctrl = idle_control(start, CTRL_PACE);
    fields(mode, parts);
    if (parts[0] == "gaps") begin
      if (parts.size() != 3) fail("gaps:PCT:SEED expected");
      ctrl.kind    = CTRL_GAPS;
      ctrl.percent = int'(number(parts[1], 0, 99));
      ctrl.seed    = 32'(number(parts[2], 0, 64'hFFFF_FFFF));
    end else if (mode != "full") begin
      if (parts.size() != 2 || parts[0] != "rate") fail($sformatf("bad pace '%s'", mode));
      ctrl.rate = thousandths(parts[1]);
      if (ctrl.rate == 0) fail("pace rate 0");
    end
    return ctrl;
  endfunction

  // on, off, random:PCT:SEED or pattern:BITS
  function automatic ctrl_cmd_t ready_control(int start, string mode);
    ctrl_cmd_t ctrl;
    string     parts[$];
    ctrl = idle_control(start, CTRL_READY);
    fields(mode, parts);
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
        if (parts.size() != 2 || parts[1].len() == 0 || parts[1].len() > PATTERN_BITS) begin
          fail($sformatf("pattern:BITS expected, 1 to %0d bits", PATTERN_BITS));
        end
        ctrl.ready          = READY_PATTERN;
        ctrl.pattern_length = parts[1].len();
        for (int i = 0; i < parts[1].len(); i++) begin
          if (parts[1][i] != "0" && parts[1][i] != "1")
            fail($sformatf("bad pattern '%s'", parts[1]));
          ctrl.pattern[i] = (parts[1][i] == "1");
        end
      end
      default: fail($sformatf("bad ready mode '%s'", mode));
    endcase
    return ctrl;
  endfunction

  function automatic ctrl_cmd_t reset_control(int start, string tokens[$]);
    ctrl_cmd_t ctrl;
    expect_count(tokens, 3, 3);
    ctrl = idle_control(start, CTRL_RESET);
    ctrl.cycles = int'(number(tokens[2], 0, 1_000_000));
    if (ctrl.cycles == 0) fail("reset of 0 cycles");
    return ctrl;
  endfunction

  function automatic void end_command(int start, string tokens[$]);
    expect_count(tokens, 2, 2);
    if (!ended || start < end_time) end_time = start;
    ended = 1;
  endfunction

  // Nothing after end is issued, and controls run in time order, file order
  // within a cycle
  function automatic void finish_stimulus(int fd, int packets);
    int        dropped;
    int        position;
    ctrl_cmd_t sorted   [$];

    $fclose(fd);
    if (!ended) begin
      stim_line = 0;
      fail("no end command");
    end

    dropped = 0;
    for (int p = 0; p < PORTS; p++) begin
      while (source_cmds[p].size() != 0 && source_cmds[p][$].start > end_time) begin
        void'(source_cmds[p].pop_back());
        dropped++;
      end
    end
    while (apb_cmds.size() != 0 && apb_cmds[$].start > end_time) begin
      void'(apb_cmds.pop_back());
      dropped++;
    end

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

    $display("stimulus %s: %0d packets, %0d APB transfers, %0d controls, end at %0d%s", stim_path,
             packets, apb_cmds.size(), ctrl_cmds.size(), end_time, (dropped != 0) ? $sformatf
             (", %0d commands after end not issued", dropped) : "");
  endfunction

  // ---------------------------------------------------------------------------
  // Router stimulus
  // ---------------------------------------------------------------------------
  // Beats on the wire from the run size and the injected error
  function automatic source_cmd_t router_source(packet_cmd_t packet);
    source_cmd_t cmd;
    int          payload;
    payload          = payload_beats(packet.size);
    cmd.start        = packet.start;
    cmd.index        = packet.index;
    cmd.header       = input_header(packet);
    cmd.total_beats  = 1 + payload;
    cmd.keep_beat    = -1;
    cmd.keep_mask    = 32'h1;
    cmd.header_keep  = packet.header_keep;
    cmd.pause_beat   = -1;
    cmd.pause_cycles = 0;
    cmd.seed         = packet.seed;
    cmd.amplitude    = 16;
    case (packet.err)
      ERR_TRUNCATE: begin
        if (packet.err_arg >= payload) begin
          fail($sformatf(
               "truncate:%0d needs a payload of more than %0d beats", packet.err_arg, packet.err_arg
               ));
        end
        cmd.total_beats = 1 + packet.err_arg;
      end
      ERR_OVERSIZE: cmd.total_beats = 1 + payload + packet.err_arg;
      ERR_KEEP: begin
        if (packet.err_arg >= payload) begin
          fail($sformatf("keep:%0d is past the payload of %0d beats", packet.err_arg, payload));
        end
        cmd.keep_beat = 1 + packet.err_arg;
      end
      default: ;
    endcase
    return cmd;
  endfunction

  // Packets take the run size and version of the last RUN write before them
  // in file order, whatever the block answers, so the packets do not depend
  // on the design. A size code of 3 builds 1,024-byte packets.
  function automatic void read_stimulus(string path);
    int                fd;
    logic        [1:0] run_size;
    logic        [7:0] run_version;
    string             line;
    string             tokens      [    $];
    int                start;
    int                port;
    int                packets;
    int                last_packet [PORTS];
    apb_cmd_t          apb;
    ctrl_cmd_t         ctrl;
    packet_cmd_t       packet;

    begin_stimulus(path);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "stimulus file '%s' cannot be opened", path);
    end

    packets     = 0;
    run_size    = RUN_RESET[1:0];
    run_version = RUN_RESET[15:8];
    foreach (last_packet[i]) last_packet[i] = 0;

    while ($fgets(
        line, fd
    ) > 0) begin
      stim_line++;
      split(line, tokens);
      if (tokens.size() == 0) continue;
      if (tokens.size() < 2 || tokens[0][0] != "@") fail("'@TIME COMMAND' expected");
      start = int'(number(tokens[0].substr(1, tokens[0].len() - 1), 0, 64'h7FFF_FFFF));

      case (tokens[1])
        "apb_write", "apb_read": begin
          apb = apb_command(start, tokens, 16'h3FFF);
          apb_cmds.push_back(apb);
          if (apb.write && apb.addr == ADDR_RUN) begin
            if (apb.strb[0]) run_size = apb.data[1:0];
            if (apb.strb[1]) run_version = apb.data[15:8];
          end
        end

        "check_counters": begin
          expect_count(tokens, 2, 2);
          if (start < last_apb) fail("APB commands must not go back in time");
          last_apb  = start;
          apb.start = start;
          apb.write = 0;
          apb.strb  = 4'h0;
          apb.data  = '0;
          for (int i = 0; i < COUNTERS; i++) begin
            apb.addr = ADDR_COUNTER + 14'(4 * i);
            apb_cmds.push_back(apb);
          end
          apb.addr = ADDR_IRQ_STATUS;
          apb_cmds.push_back(apb);
        end

        "pkt": begin
          if (tokens.size() < 3) fail("pkt needs an input");
          port = int'(number(tokens[2], 0, LAST_PORT));
          packet = packet_command(start, packets, tokens);
          packet.size    = (run_size == 2'd3) ? 2'd2 : run_size;
          packet.version = run_version;
          if (start < last_packet[port]) fail("packets of one input must not go back in time");
          last_packet[port] = start;
          source_cmds[port].push_back(router_source(packet));
          packets++;
        end

        "pace": begin
          expect_count(tokens, 4, 4);
          ctrl = pace_control(start, tokens[3]);
          ctrl.port = int'(number(tokens[2], 0, LAST_PORT));
          ctrl_cmds.push_back(ctrl);
        end

        "ready": begin
          expect_count(tokens, 4, 4);
          ctrl = ready_control(start, tokens[3]);
          ctrl.port = int'(number(tokens[2], 0, LAST_PORT));
          ctrl_cmds.push_back(ctrl);
        end

        "reset": begin
          ctrl_cmds.push_back(reset_control(start, tokens));
          run_size    = RUN_RESET[1:0];
          run_version = RUN_RESET[15:8];
        end

        "end": end_command(start, tokens);

        default: fail($sformatf("unknown command '%s'", tokens[1]));
      endcase
    end
    finish_stimulus(fd, packets);
  endfunction

endpackage
