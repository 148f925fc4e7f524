// =============================================================================
// cpr_fdw_tb_pkg.sv : engine testbench records, packets and stimulus reader
// =============================================================================

package cpr_fdw_tb_pkg;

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
  import cpr_tb_pkg::apb_cmd_t;
  import cpr_tb_pkg::ctrl_cmd_t;
  import cpr_tb_pkg::source_cmd_t;
  import cpr_tb_pkg::payload_word;
  import cpr_tb_pkg::header_sum;
  import cpr_tb_stim_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and registers
  // ---------------------------------------------------------------------------
  localparam int BEAT_BYTES = 32;
  localparam int LANES = 8;
  localparam logic [11:0] ADDR_RUN = 12'h004;
  localparam logic [11:0] ADDR_COMMAND = 12'h024;
  localparam logic [11:0] ADDR_TABLE_OP = 12'h084;
  localparam logic [31:0] RUN_RESET = 32'h0000_0102;
  localparam logic [31:0] NOISE_KEY = 32'h5A5A_5A5A;
  localparam int COUNTERS = 10;

  // ---------------------------------------------------------------------------
  // Stimulus records
  // ---------------------------------------------------------------------------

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


  // ---------------------------------------------------------------------------
  // Packet contents
  // ---------------------------------------------------------------------------
  function automatic int payload_beats(logic [1:0] size);
    return (size == 2'd3) ? 32 : (8 << size);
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

  // Beats on the wire of one packet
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
    cmd.amplitude    = packet.amplitude;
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
  function automatic packet_cmd_t packet_command(int start, int index, string tokens[$],
                                                 logic [1:0] size, logic [7:0] version);
    packet_cmd_t    cmd;
    string          key;
    string          value;
    string          parts   [$];
    packet_fields_t common;
    int             payload;

    cmd.start        = start;
    cmd.index        = index;
    cmd.flags        = -1;
    cmd.amplitude    = 16;
    cmd.err          = ERR_NONE;
    cmd.err_arg      = 0;
    cmd.keep_mask    = '0;
    cmd.pause_beat   = -1;
    cmd.pause_cycles = 0;
    cmd.size         = size;
    cmd.version      = version;
    common           = no_fields();
    payload          = payload_beats(size);

    for (int i = 2; i < tokens.size(); i++) begin
      key_value(tokens[i], key, value);
      if (packet_field(key, value, common)) continue;
      case (key)
        "flags": cmd.flags = int'(number(value, 0, 255));
        "amp": begin
          cmd.amplitude = int'(number(value, 0, 16));
          if (cmd.amplitude == 0) fail("amp=0");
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

  // Packets take the size and version of the last RUN write before them in
  // file order, whatever the engine answers, so they do not depend on the
  // design.
  function automatic void read_stimulus(string path);
    int             fd;
    logic     [1:0] run_size;
    logic     [7:0] run_version;
    string          line;
    string          tokens      [$];
    int             start;
    int             packets;
    int             last_packet;
    apb_cmd_t       apb;

    begin_stimulus(path);
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "stimulus file '%s' cannot be opened", path);

    packets     = 0;
    run_size    = RUN_RESET[1:0];
    run_version = RUN_RESET[15:8];
    last_packet = 0;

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
          apb = apb_command(start, tokens, 16'h0FFF);
          cpr_tb_pkg::apb_cmds.push_back(apb);
          if (apb.write && apb.addr[11:0] == ADDR_RUN) begin
            if (apb.strb[0]) run_size = apb.data[1:0];
            if (apb.strb[1]) run_version = apb.data[15:8];
          end
        end

        "pkt": begin
          if (start < last_packet) fail("packets must not go back in time");
          last_packet = start;
          cpr_tb_pkg::source_cmds[0].push_back(
              engine_source(packet_command(start, packets, tokens, run_size, run_version)));
          packets++;
        end

        "pace": begin
          expect_count(tokens, 3, 3);
          cpr_tb_pkg::ctrl_cmds.push_back(pace_control(start, tokens[2]));
        end

        "ready": begin
          expect_count(tokens, 3, 3);
          cpr_tb_pkg::ctrl_cmds.push_back(ready_control(start, tokens[2]));
        end

        "reset": begin
          cpr_tb_pkg::ctrl_cmds.push_back(reset_control(start, tokens));
          run_size    = RUN_RESET[1:0];
          run_version = RUN_RESET[15:8];
        end

        // deposit I VALUE: counter register i set from the testbench
        "deposit": begin
          ctrl_cmd_t ctrl;
          expect_count(tokens, 4, 4);
          ctrl = idle_control(start, cpr_tb_pkg::CTRL_DEPOSIT);
          ctrl.port = int'(number(tokens[2], 0, COUNTERS - 1));
          ctrl.seed = 32'(number(tokens[3], 0, 64'hFFFF_FFFF));
          cpr_tb_pkg::ctrl_cmds.push_back(ctrl);
        end

        "end": end_command(start, tokens);

        default: fail($sformatf("unknown command '%s'", tokens[1]));
      endcase
    end
    finish_stimulus(fd, packets);
  endfunction

endpackage
