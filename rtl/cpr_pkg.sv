// =============================================================================
// cpr_pkg.sv : Campobasso-PR shared widths, fields and types
// =============================================================================

package cpr_pkg;

  // The package holds the whole field and register set, which software and
  // testbenches share, so not every constant has a reader in the RTL.
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Field widths are fixed at the full-size build. Core parameters choose how
  // many ports, streams, positions and slots are used.
  localparam int BEAT_BITS = 256;
  localparam int BEAT_BYTES = 32;
  localparam int KEEP_BITS = BEAT_BYTES;
  localparam int PORTS_MAX = 4;
  localparam int PORT_BITS = 2;
  localparam int STREAMS_MAX = 64;
  localparam int STREAM_BITS = 6;
  localparam int WINDOW_MAX = 16;
  localparam int POSITION_BITS = 4;
  localparam int SLOTS_MAX = 256;
  localparam int SLOT_BITS = 8;
  localparam int SLOT_BEATS = 32;
  localparam int BEAT_INDEX_BITS = 5;
  localparam int BANKS = 8;
  localparam int BANK_BITS = 3;
  localparam int BANK_DEPTH = 1024;
  localparam int BANK_ADDR_BITS = 10;
  localparam int SOURCE_BITS = 4;
  localparam int GROUP_BITS = 6;
  localparam int TABLE_ENTRIES = 1024;
  localparam int TABLE_INDEX_BITS = SOURCE_BITS + GROUP_BITS;
  localparam int SEQ_BITS = 32;
  localparam int NODE_BITS = 16;
  localparam int EPOCH_BITS = 16;
  localparam int USER_FLAG_BITS = 7;
  localparam int RECORD_DEPTH = 1024;
  localparam int RECORD_ADDR_BITS = 10;

  typedef logic [BEAT_BITS-1:0] beat_t;
  typedef logic [KEEP_BITS-1:0] keep_t;
  typedef logic [PORT_BITS-1:0] port_t;
  typedef logic [STREAM_BITS-1:0] stream_t;
  typedef logic [POSITION_BITS-1:0] position_t;
  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [BEAT_INDEX_BITS-1:0] beat_index_t;
  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [BANK_ADDR_BITS-1:0] bank_addr_t;
  typedef logic [SOURCE_BITS-1:0] source_t;
  typedef logic [GROUP_BITS-1:0] group_t;
  typedef logic [TABLE_INDEX_BITS-1:0] table_index_t;
  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [NODE_BITS-1:0] node_t;
  typedef logic [EPOCH_BITS-1:0] epoch_t;
  typedef logic [USER_FLAG_BITS-1:0] user_flags_t;

  // ---------------------------------------------------------------------------
  // Packet header, first beat, byte 0 in tdata[7:0]
  // ---------------------------------------------------------------------------
  // Multi-byte fields are big-endian. The checksum word is formed from bytes
  // 2i (high) and 2i+1 (low) for i = 0..15.
  localparam int HDR_VERSION_BYTE = 0;
  localparam int HDR_SOURCE_BYTE = 1;  // bits 3:0
  localparam int HDR_GROUP_BYTE = 2;  // bits 5:0
  localparam int HDR_SIZE_BYTE = 3;  // bits 1:0
  localparam int HDR_SEQ_BYTE = 4;  // bytes 4..7
  localparam int HDR_FLAGS_BYTE = 8;
  localparam int HDR_CHECKSUM_BYTE = 10;  // bytes 10..11
  localparam int HDR_DEST_BYTE = 12;  // bytes 12..13, output only
  localparam int HDR_EPOCH_BYTE = 14;  // bytes 14..15, output only
  localparam int HDR_WORDS = 16;
  localparam int FLAG_FILL_BIT = 0;

  typedef enum logic [1:0] {
    SIZE_256  = 2'd0,
    SIZE_512  = 2'd1,
    SIZE_1024 = 2'd2,
    SIZE_NONE = 2'd3
  } size_code_e;

  typedef struct packed {
    logic [7:0]  version;
    source_t     source;
    group_t      group;
    size_code_e  size_code;
    seq_t        seq;
    logic        fill;
    user_flags_t user_flags;
    logic [15:0] checksum;
    node_t       dest;
    epoch_t      epoch;
  } header_t;

  function automatic logic [7:0] beat_byte(input beat_t data, input int index);
    return data[8*index+:8];
  endfunction

  function automatic header_t header_unpack(input beat_t data);
    header_t header;
    header.version = beat_byte(data, HDR_VERSION_BYTE);
    header.source = beat_byte(data, HDR_SOURCE_BYTE) [SOURCE_BITS-1:0];
    header.group = beat_byte(data, HDR_GROUP_BYTE) [GROUP_BITS-1:0];
    header.size_code = size_code_e'(beat_byte(data, HDR_SIZE_BYTE) [1:0]);
    header.seq = {
      beat_byte(data, HDR_SEQ_BYTE),
      beat_byte(data, HDR_SEQ_BYTE + 1),
      beat_byte(data, HDR_SEQ_BYTE + 2),
      beat_byte(data, HDR_SEQ_BYTE + 3)
    };
    header.fill = beat_byte(data, HDR_FLAGS_BYTE) [FLAG_FILL_BIT];
    header.user_flags = beat_byte(data, HDR_FLAGS_BYTE) [7:1];
    header.checksum = {beat_byte(data, HDR_CHECKSUM_BYTE), beat_byte(data, HDR_CHECKSUM_BYTE + 1)};
    header.dest = {beat_byte(data, HDR_DEST_BYTE), beat_byte(data, HDR_DEST_BYTE + 1)};
    header.epoch = {beat_byte(data, HDR_EPOCH_BYTE), beat_byte(data, HDR_EPOCH_BYTE + 1)};
    return header;
  endfunction

  // Reserved bytes are sent as zero
  function automatic beat_t header_pack(input header_t header);
    beat_t data;
    data                             = '0;
    data[8*HDR_VERSION_BYTE+:8]      = header.version;
    data[8*HDR_SOURCE_BYTE+:8]       = 8'(header.source);
    data[8*HDR_GROUP_BYTE+:8]        = 8'(header.group);
    data[8*HDR_SIZE_BYTE+:8]         = 8'(header.size_code);
    data[8*HDR_SEQ_BYTE+:8]          = header.seq[31:24];
    data[8*(HDR_SEQ_BYTE+1)+:8]      = header.seq[23:16];
    data[8*(HDR_SEQ_BYTE+2)+:8]      = header.seq[15:8];
    data[8*(HDR_SEQ_BYTE+3)+:8]      = header.seq[7:0];
    data[8*HDR_FLAGS_BYTE+:8]        = {header.user_flags, header.fill};
    data[8*HDR_CHECKSUM_BYTE+:8]     = header.checksum[15:8];
    data[8*(HDR_CHECKSUM_BYTE+1)+:8] = header.checksum[7:0];
    data[8*HDR_DEST_BYTE+:8]         = header.dest[15:8];
    data[8*(HDR_DEST_BYTE+1)+:8]     = header.dest[7:0];
    data[8*HDR_EPOCH_BYTE+:8]        = header.epoch[15:8];
    data[8*(HDR_EPOCH_BYTE+1)+:8]    = header.epoch[7:0];
    return data;
  endfunction

  function automatic logic [15:0] header_word(input beat_t data, input int index);
    return {data[16*index+:8], data[16*index+8+:8]};
  endfunction

  function automatic logic [15:0] ones_add(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

  function automatic int unsigned payload_beats(input size_code_e code);
    case (code)
      SIZE_256: return 8;
      SIZE_512: return 16;
      default:  return 32;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Serial-number arithmetic over 2^32
  // ---------------------------------------------------------------------------
  function automatic logic signed [SEQ_BITS-1:0] seq_diff(input seq_t a, input seq_t b);
    return signed'(a - b);
  endfunction

  function automatic logic seq_before(input seq_t a, input seq_t b);
    return seq_diff(a, b) < 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Remap table entry, same layout in RAM and on APB
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;           // 31
    logic       reserved_30;
    stream_t    stream;          // 29:24
    logic [5:0] reserved_23_18;
    port_t      port;            // 17:16
    node_t      dest;            // 15:0
  } table_entry_t;

  // Per-stream route record, one per table copy
  typedef struct packed {
    logic    attached;
    source_t source;
    group_t  group;
    port_t   port;
    node_t   dest;
  } route_t;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    LOOKUP_ROUTED    = 3'd0,
    LOOKUP_UNROUTED  = 3'd1,
    LOOKUP_SEQ_ERROR = 3'd2,
    LOOKUP_LATE      = 3'd3,
    LOOKUP_DUPLICATE = 3'd4
  } lookup_result_e;

  typedef enum logic [1:0] {
    COMMIT_HELD      = 2'd0,
    COMMIT_LATE      = 2'd1,
    COMMIT_DUPLICATE = 2'd2,
    COMMIT_OVERRUN   = 2'd3
  } commit_result_e;

  // ---------------------------------------------------------------------------
  // Run configuration, from cpr_ctrl to every unit
  // ---------------------------------------------------------------------------
  typedef struct packed {
    size_code_e           size_code;
    logic [7:0]           version;
    logic [15:0]          tick_prescaler;
    logic [4:0]           due_lag;
    logic [9:0]           timeout;
    logic [4:0]           jump_limit;
    logic [15:0]          admission_bound;
    logic [SLOT_BITS:0]   stream_cap;
    logic [SLOT_BITS:0]   output_cap;
    logic [19:0]          stall_limit;
    logic [PORTS_MAX-1:0] output_enable;
  } config_t;

  // Configuration reset values
  localparam size_code_e CFG_SIZE_RESET = SIZE_1024;
  localparam logic [7:0] CFG_VERSION_RESET = 8'h01;
  localparam logic [15:0] CFG_PRESCALER_RESET = 16'd64;
  localparam logic [4:0] CFG_LAG_RESET = 5'd4;
  localparam logic [9:0] CFG_TIMEOUT_RESET = 10'd100;
  localparam logic [4:0] CFG_JUMP_RESET = 5'd4;
  localparam logic [15:0] CFG_ADMIT_RESET = 16'd1024;
  localparam logic [8:0] CFG_STREAM_CAP_RESET = 9'd16;
  localparam logic [8:0] CFG_OUTPUT_CAP_RESET = 9'd96;
  localparam logic [19:0] CFG_STALL_RESET = 20'd4096;
  localparam int LAG_MAX = 16;
  localparam int TIMEOUT_MAX = 1000;
  localparam int ADMIT_MIN = 64;

  // G resynchronisation after a run of sequence errors
  localparam int RESYNC_HEADERS = 4;

  // ---------------------------------------------------------------------------
  // Event pulses towards the counters and interrupt causes
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic malformed;
    logic unrouted;
    logic seq_error;
    logic no_slot;
    logic late;
    logic duplicate;
  } ingress_events_t;

  typedef struct packed {
    logic late;
    logic duplicate;
    logic overrun;
    logic flush_done;
  } stream_events_t;

  typedef struct packed {
    logic fill_sent;
    logic discarded;
    logic stalled;
  } egress_events_t;

  typedef struct packed {
    logic commit_done;
    logic late_commit;
  } remap_events_t;

  typedef enum int {
    CNT_MALFORMED    = 0,
    CNT_UNROUTED     = 1,
    CNT_SEQ_ERROR    = 2,
    CNT_NO_SLOT      = 3,
    CNT_LATE         = 4,
    CNT_DUPLICATE    = 5,
    CNT_OVERRUN      = 6,
    CNT_FILLS        = 7,
    CNT_DISCARDED    = 8,
    CNT_LATE_COMMITS = 9,
    CNT_REFUSED      = 10,
    CNT_FLUSHES      = 11
  } counter_e;
  localparam int COUNTERS = 12;

  typedef enum int {
    IRQ_COMMIT_DONE  = 0,
    IRQ_REFUSED      = 1,
    IRQ_LATE_COMMIT  = 2,
    IRQ_MALFORMED    = 3,
    IRQ_SEQ_ERROR    = 4,
    IRQ_NO_SLOT      = 5,
    IRQ_OVERRUN      = 6,
    IRQ_OUTPUT_STALL = 7
  } irq_cause_e;
  localparam int IRQ_CAUSES = 8;

  // ---------------------------------------------------------------------------
  // APB register map, byte addresses
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_BITS = 14;

  localparam logic [13:0] REG_ID = 14'h0000;
  localparam logic [13:0] REG_RUN = 14'h0004;  // size code, version
  localparam logic [13:0] REG_TICK = 14'h0008;
  localparam logic [13:0] REG_LAG = 14'h000C;
  localparam logic [13:0] REG_TIMEOUT = 14'h0010;
  localparam logic [13:0] REG_JUMP = 14'h0014;
  localparam logic [13:0] REG_ADMIT = 14'h0018;
  localparam logic [13:0] REG_STREAM_CAP = 14'h001C;
  localparam logic [13:0] REG_OUTPUT_CAP = 14'h0020;
  localparam logic [13:0] REG_STALL_LIMIT = 14'h0024;
  localparam logic [13:0] REG_OUTPUT_EN = 14'h0028;
  localparam logic [13:0] REG_BOUNDARY = 14'h0030;  // N for the next commit
  localparam logic [13:0] REG_COMMAND = 14'h0034;
  localparam logic [13:0] REG_STATUS = 14'h0040;
  localparam logic [13:0] REG_STATION_SEQ = 14'h0044;  // G
  localparam logic [13:0] REG_ARMED_BOUNDARY = 14'h0048;  // B
  localparam logic [13:0] REG_IRQ_STATUS = 14'h0050;
  localparam logic [13:0] REG_IRQ_ENABLE = 14'h0054;
  localparam logic [13:0] REG_OUTPUT_STALL = 14'h0058;
  localparam logic [13:0] REG_COUNTER_BASE = 14'h0080;  // 12 words
  localparam logic [13:0] REG_SHADOW_BASE = 14'h1000;  // 1,024 words
  localparam logic [13:0] REG_ACTIVE_BASE = 14'h2000;  // 1,024 words, read only

  localparam logic [31:0] ID_VALUE = 32'h4350_5201;

  // COMMAND fields
  localparam int CMD_COMMIT_BIT = 0;
  localparam int CMD_FLUSH_BIT = 1;
  localparam int CMD_STREAM_LSB = 8;

  // STATUS fields
  localparam int STATUS_ARMED_BIT = 0;
  localparam int STATUS_RETIRING_BIT = 1;
  localparam int STATUS_COPYING_BIT = 2;
  localparam int STATUS_FLUSH_BIT = 3;
  localparam int STATUS_G_VALID_BIT = 4;
  localparam int STATUS_CLEARING_BIT = 5;
  localparam int STATUS_ATTACHED_BIT = 6;
  localparam int STATUS_FLUSH_ERR_BIT = 7;
  localparam int STATUS_EPOCH_LSB = 16;

  /* verilator lint_on UNUSEDPARAM */

endpackage
