// =============================================================================
// cpr_tb_pkg.sv : testbench types, stimulus store and packet helpers
// =============================================================================

package cpr_tb_pkg;

  // ---------------------------------------------------------------------------
  // Sizes and register addresses
  // ---------------------------------------------------------------------------
  localparam int PORTS = 4;
  localparam int BEAT_BITS = 256;
  localparam int BEAT_BYTES = 32;
  localparam int HEADER_WORDS = 16;
  localparam int COUNTERS = 12;

  localparam logic [13:0] ADDR_RUN = 14'h0004;
  localparam logic [13:0] ADDR_IRQ_STATUS = 14'h0050;
  localparam logic [13:0] ADDR_COUNTER = 14'h0080;

  localparam logic [31:0] RUN_RESET = 32'h0000_0102;

  // Pacing credit is kept in 1/512 byte, so at 64 MHz a rate in Mb/s is
  // exactly the credit earned each cycle
  localparam int PACE_BEAT_COST = BEAT_BYTES * 512;

  typedef logic [BEAT_BITS-1:0] beat_t;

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
    ERR_KEEP,
    ERR_FILLBIT
  } err_kind_e;

  // Reserved bits of header bytes 1 to 3, byte 1 in bits 23:16
  localparam logic [23:0] RESERVED_MASK = 24'hF0_C0FC;

  typedef struct {
    int          start;
    int          index;
    int          source;
    int          group;
    int unsigned seq_number;
    int          flags;
    int unsigned seed;
    err_kind_e   err;
    int          err_arg;
    int          header_keep;
    logic [23:0] reserved;
    logic [1:0]  size;
    logic [7:0]  version;
  } packet_cmd_t;

  typedef struct {
    int          start;
    bit          write;
    logic [13:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } apb_cmd_t;

  typedef enum int {
    CTRL_PACE,
    CTRL_GAPS,
    CTRL_READY,
    CTRL_RESET,
    CTRL_END,
    CTRL_DEPOSIT
  } ctrl_kind_e;

  typedef enum int {
    READY_ON,
    READY_OFF,
    READY_RANDOM,
    READY_PATTERN
  } ready_mode_e;

  localparam int PATTERN_BITS = 1024;

  // Pace rate 0 stands for full speed. A pattern holds its first bit in bit 0.
  typedef struct {
    int                      start;
    ctrl_kind_e              kind;
    int                      port;
    int                      rate;
    ready_mode_e             ready;
    int                      percent;
    int unsigned             seed;
    logic [PATTERN_BITS-1:0] pattern;
    int                      pattern_length;
    int                      cycles;
  } ctrl_cmd_t;

  // One packet as an AXI4-Stream source sends it. A pause holds tvalid low
  // before payload beat pause_beat, and amplitude keeps the low bits of
  // every sample part.
  typedef struct {
    int          start;
    int          index;
    beat_t       header;
    int          total_beats;
    int          keep_beat;
    logic [31:0] keep_mask;
    int          header_keep;
    int          pause_beat;
    int          pause_cycles;
    int unsigned seed;
    int          amplitude;
  } source_cmd_t;

  source_cmd_t source_cmds[PORTS][$];
  apb_cmd_t apb_cmds[$];
  ctrl_cmd_t ctrl_cmds[$];
  int end_time;
  int log_fd;

  // ---------------------------------------------------------------------------
  // Payload and header contents
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] payload_word(logic [31:0] seed, logic [31:0] index);
    logic [31:0] x;
    x = seed * 32'h9E37_79B1 + index * 32'h85EB_CA77 + 32'h1656_67B1;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A_2D39;
    x = x ^ (x >> 15);
    return x;
  endfunction

  function automatic beat_t payload_beat(logic [31:0] seed, int beat);
    beat_t data;
    for (int w = 0; w < BEAT_BYTES / 4; w++) begin
      data[32*w+:32] = payload_word(seed, 32'(beat * (BEAT_BYTES / 4) + w));
    end
    return data;
  endfunction

  // Each 16-bit part keeps its low bits, sign-extended
  function automatic logic [15:0] limit_part(logic [15:0] part, int amplitude);
    logic [15:0] value;
    value = part;
    for (int b = amplitude; b < 16; b++) value[b] = part[amplitude-1];
    return value;
  endfunction

  function automatic beat_t source_beat(source_cmd_t cmd, int beat);
    beat_t        data;
    logic  [31:0] word;
    data = payload_beat(cmd.seed, beat);
    if (cmd.amplitude < 16) begin
      for (int w = 0; w < BEAT_BYTES / 4; w++) begin
        word = data[32*w+:32];
        data[32*w+:32] = {
          limit_part(word[31:16], cmd.amplitude), limit_part(word[15:0], cmd.amplitude)
        };
      end
    end
    return data;
  endfunction

  function automatic logic [7:0] header_byte(beat_t header, int index);
    return header[8*index+:8];
  endfunction

  // Ones'-complement sum of the 16 big-endian header words
  function automatic logic [15:0] header_sum(beat_t header);
    logic [31:0] sum;
    sum = '0;
    for (int w = 0; w < HEADER_WORDS; w++) begin
      sum = sum + {16'd0, header[16*w+:8], header[16*w+8+:8]};
    end
    sum = {16'd0, sum[15:0]} + {16'd0, sum[31:16]};
    sum = {16'd0, sum[15:0]} + {16'd0, sum[31:16]};
    return sum[15:0];
  endfunction

  function automatic bit header_checksum_ok(beat_t header);
    return header_sum(header) == 16'hFFFF;
  endfunction

  // Reserved bytes and bytes 12 to 15 get seeded noise, which the block ignores.
  // The reserved bits of bytes 1 to 3 come from the packet command.
  function automatic beat_t input_header(packet_cmd_t cmd);
    beat_t        header;
    logic  [31:0] noise;
    logic  [15:0] checksum;

    for (int b = 0; b < BEAT_BYTES; b += 4) begin
      noise = payload_word(~cmd.seed, 32'(b));
      header[8*b+:32] = noise;
    end

    header[0+:8] = (cmd.err == ERR_VERSION) ? cmd.version + 8'd1 : cmd.version;
    header[8+:8] = {cmd.reserved[23:20], 4'(cmd.source)};
    header[16+:8] = {cmd.reserved[15:14], 6'(cmd.group)};
    header[24+:8] = {
      cmd.reserved[7:2],
      (cmd.err == ERR_SIZE) ? ((cmd.size == 2'd2) ? 2'd0 : cmd.size + 2'd1) : cmd.size
    };
    header[32+:8] = cmd.seq_number[31:24];
    header[40+:8] = cmd.seq_number[23:16];
    header[48+:8] = cmd.seq_number[15:8];
    header[56+:8] = cmd.seq_number[7:0];
    header[64+:8] = {7'(cmd.flags), cmd.err == ERR_FILLBIT};
    header[80+:16] = '0;

    checksum = ~header_sum(header);
    if (cmd.err == ERR_CHECKSUM) begin
      checksum = checksum ^ 16'h0001;
    end
    header[80+:8] = checksum[15:8];
    header[88+:8] = checksum[7:0];
    return header;
  endfunction

  function automatic int payload_beats(logic [1:0] size);
    return 8 << size;
  endfunction

  // ---------------------------------------------------------------------------
  // CRC-32 (zlib), four table slices of one word each
  // ---------------------------------------------------------------------------
  logic [31:0] crc_table[4][256];

  function automatic void crc_init();
    logic [31:0] c;
    for (int n = 0; n < 256; n++) begin
      c = 32'(n);
      for (int k = 0; k < 8; k++) begin
        c = c[0] ? (32'hEDB8_8320 ^ (c >> 1)) : (c >> 1);
      end
      crc_table[0][n] = c;
    end
    for (int n = 0; n < 256; n++) begin
      for (int s = 1; s < 4; s++) begin
        c = crc_table[s-1][n];
        crc_table[s][n] = crc_table[0][c[7:0]] ^ (c >> 8);
      end
    end
  endfunction

  // The running value is kept uninverted between calls
  function automatic logic [31:0] crc_beat(logic [31:0] crc, beat_t data);
    logic [31:0] c;
    c = crc;
    for (int w = 0; w < BEAT_BYTES / 4; w++) begin
      c = c ^ data[32*w+:32];
      c = crc_table[3][c[7:0]] ^ crc_table[2][c[15:8]] ^ crc_table[1][c[23:16]] ^ crc_table[0][c[31:24]];
    end
    return c;
  endfunction

  // Header bytes in wire order, byte 0 first
  function automatic string header_hex(beat_t header);
    beat_t swapped;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      swapped[8*(BEAT_BYTES-1-b)+:8] = header[8*b+:8];
    end
    return $sformatf("%064h", swapped);
  endfunction

  // ---------------------------------------------------------------------------
  // Log
  // ---------------------------------------------------------------------------
  int violations;

  function automatic void log_line(string text);
    $fdisplay(log_fd, "%s", text);
  endfunction

  function automatic void violation(int cycle, string text);
    violations++;
    $fdisplay(log_fd, "violation %0d %s", cycle, text);
    $fflush(log_fd);
    $error("violation at cycle %0d: %s", cycle, text);
  endfunction

  // xorshift32, the same seq_number in every simulator
  function automatic logic [31:0] next_random(logic [31:0] state);
    logic [31:0] x;
    x = state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic logic [31:0] random_seed(logic [31:0] seed);
    logic [31:0] x;
    x = payload_word(seed, 32'hFFFF_FFFF);
    return (x == 0) ? 32'h1 : x;
  endfunction

endpackage
