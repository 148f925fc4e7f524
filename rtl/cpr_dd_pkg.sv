// =============================================================================
// cpr_dd_pkg.sv : dedispersion engine widths, fields and types
// =============================================================================

package cpr_dd_pkg;

  // The package holds the whole field and register set, which software and
  // testbenches share, so not every constant has a reader in the RTL.
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Packet sizes
  // ---------------------------------------------------------------------------
  localparam int BEAT_BITS = 256;
  localparam int BEAT_BYTES = 32;
  localparam int LANES = 8;
  localparam int SAMPLE_BITS = 16;
  localparam int SOURCE_BITS = 4;
  localparam int GROUP_BITS = 6;
  localparam int MAP_ENTRIES = 1024;
  localparam int MAP_INDEX_BITS = SOURCE_BITS + GROUP_BITS;
  localparam int PAYLOAD_BEATS_MAX = 32;
  localparam int BEAT_INDEX_BITS = 5;
  localparam int LOG2_BITS = 3;
  // Channels of one packet, at most
  localparam int PACKET_CHANNELS = 8;
  localparam int SEQ_BITS = 32;
  localparam int EPOCH_BITS = 16;
  localparam int BACK_LIMIT = 4096;

  typedef logic [BEAT_BITS-1:0] beat_t;
  typedef logic [BEAT_BYTES-1:0] keep_t;
  typedef logic [MAP_INDEX_BITS-1:0] map_index_t;
  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [EPOCH_BITS-1:0] epoch_t;
  typedef logic [LOG2_BITS-1:0] log2_t;

  // ---------------------------------------------------------------------------
  // Full-size build, the top-level parameters' defaults
  // ---------------------------------------------------------------------------
  localparam int CHANNELS_FULL = 256;
  localparam int BANKS_FULL = 32;
  localparam int TRIALS_FULL = 64;
  localparam int RING_BINS_FULL = 512;
  localparam int WIDTHS_FULL = 6;
  localparam int KLIM_MAX_FULL = 480;
  localparam int OPEN_BINS = 4;

  // ---------------------------------------------------------------------------
  // Arithmetic widths
  // ---------------------------------------------------------------------------
  // Power p = I^2 + Q^2 fits 32 bits unsigned, a packet's sum of at most 256
  // samples per channel 40 bits.
  localparam int SQUARE_BITS = 32;
  localparam int POWER_SUM_BITS = 40;
  localparam int POWER_BITS = 32;
  localparam int SHIFT_BITS = 5;
  // Running mean in units of 2^-8 of a power
  localparam int MEAN_FRACTION_BITS = 8;
  localparam int MEAN_BITS = POWER_BITS + MEAN_FRACTION_BITS;
  localparam int DEVIATION_BITS = MEAN_BITS + 2;
  localparam int RATE_BITS = 4;
  localparam int GAIN_BITS = 16;
  localparam int VALUE_BITS = 16;
  // Slope in bins per trial step with 12 fraction bits
  localparam int SLOPE_BITS = 16;
  localparam int SLOPE_FRACTION_BITS = 12;
  localparam int D0_BITS = 12;
  localparam int KLIM_BITS = 9;
  localparam int JUMP_BITS = 16;
  localparam int INPUT_STOP_BITS = 16;
  localparam int SCALE_BITS = 16;
  localparam int SCALE_SHIFT = 16;
  localparam int FIGURE_BITS = 16;
  localparam int RUN_BITS = 8;
  localparam int WIDTH_CODE_BITS = 3;
  localparam int EXPECT_BITS = 11;

  typedef logic [POWER_BITS-1:0] power_t;
  typedef logic [MEAN_BITS-1:0] mean_t;
  typedef logic [GAIN_BITS-1:0] gain_t;
  typedef logic signed [VALUE_BITS-1:0] value_t;
  typedef logic [SLOPE_BITS-1:0] slope_t;
  typedef logic [D0_BITS-1:0] d0_t;
  typedef logic [KLIM_BITS-1:0] klim_t;
  typedef logic [SHIFT_BITS-1:0] shift_t;
  typedef logic [RATE_BITS-1:0] rate_t;
  typedef logic [SCALE_BITS-1:0] scale_t;
  typedef logic signed [FIGURE_BITS-1:0] figure_t;
  typedef logic [RUN_BITS-1:0] run_length_t;
  typedef logic [WIDTH_CODE_BITS-1:0] width_code_t;
  typedef logic [EXPECT_BITS-1:0] expect_t;

  // ---------------------------------------------------------------------------
  // Packet header, first beat, byte 0 in tdata[7:0], big-endian fields
  // ---------------------------------------------------------------------------
  localparam int HDR_VERSION_BYTE = 0;
  localparam int HDR_SOURCE_BYTE = 1;  // bits 3:0
  localparam int HDR_GROUP_BYTE = 2;  // bits 5:0
  localparam int HDR_SIZE_BYTE = 3;  // bits 1:0
  localparam int HDR_SEQ_BYTE = 4;  // bytes 4..7
  localparam int HDR_FLAGS_BYTE = 8;  // bit 0 fill
  localparam int HDR_CHECKSUM_BYTE = 10;  // bytes 10..11
  localparam int HDR_WORDS = 16;
  localparam int FLAG_FILL_BIT = 0;

  typedef enum logic [1:0] {
    SIZE_256  = 2'd0,
    SIZE_512  = 2'd1,
    SIZE_1024 = 2'd2,
    SIZE_NONE = 2'd3
  } size_code_e;

  function automatic logic [7:0] beat_byte(input beat_t data, input int index);
    return data[8*index+:8];
  endfunction

  function automatic logic [15:0] header_word(input beat_t data, input int index);
    return {data[16*index+:8], data[16*index+8+:8]};
  endfunction

  function automatic logic [15:0] ones_add(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

  // log2 of the payload beats P
  function automatic log2_t payload_log2(input size_code_e code);
    case (code)
      SIZE_256: return 3'd3;
      SIZE_512: return 3'd4;
      default:  return 3'd5;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Serial-number arithmetic over 2^32
  // ---------------------------------------------------------------------------
  function automatic logic signed [SEQ_BITS-1:0] seq_diff(input seq_t a, input seq_t b);
    return signed'(a - b);
  endfunction

  // ---------------------------------------------------------------------------
  // Table entries
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    logic [7:0] base;
  } map_entry_t;

  typedef struct packed {
    logic  restart;
    gain_t gain;
  } gain_entry_t;

  typedef enum logic [1:0] {
    TABLE_MAP   = 2'd0,
    TABLE_GAIN  = 2'd1,
    TABLE_SLOPE = 2'd2,
    TABLE_MEAN  = 2'd3
  } table_id_e;

  typedef enum logic [1:0] {
    TABLE_OP_NONE        = 2'd0,
    TABLE_OP_WRITE       = 2'd1,
    TABLE_OP_READ_ACTIVE = 2'd2,
    TABLE_OP_READ_SHADOW = 2'd3
  } table_op_e;

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LOOKUP_ACCEPTED  = 2'd0,
    LOOKUP_SEQ_ERROR = 2'd1,
    LOOKUP_UNMAPPED  = 2'd2
  } lookup_result_e;

  // Sweep to search events
  typedef enum logic [1:0] {
    RESULT_PASS    = 2'd0,
    RESULT_SKIP    = 2'd1,
    RESULT_RESTART = 2'd2
  } result_kind_e;

  // Request at edge t, response valid in the cycle after edge t + LOOKUP_LATENCY - 1
  localparam int LOOKUP_LATENCY = 3;
  // Gain and slope reads: request at edge t, data at edge t + READ_LATENCY
  localparam int GAIN_LATENCY = 2;
  localparam int SLOPE_LATENCY = 2;
  // Store read: address at edge t, data at edge t + STORE_LATENCY
  localparam int STORE_LATENCY = 2;
  // Verdict queue depth, packets between the ingress and the store writes
  localparam int VERDICT_DEPTH = 4;
  // Candidate FIFO depth
  localparam int RECORD_DEPTH = 32;

  // ---------------------------------------------------------------------------
  // Candidate record, 128 bits, one AXI4-Stream transfer
  // ---------------------------------------------------------------------------
  localparam int RECORD_BITS = 128;

  typedef struct packed {
    logic flag_run_max;
    logic flag_cut_rebase;
    logic flag_cut_skip;
    logic flag_skipped;
    logic flag_incomplete;
    logic flag_clamped;
  } record_flags_t;

  // Bit 127 first. Reserved fields are zero.
  typedef struct packed {
    logic [1:0]    reserved_flags;
    record_flags_t flags;           // 125:120
    logic [4:0]    reserved_width;
    width_code_t   width_code;      // 114:112, width 2^code bins
    logic [1:0]    reserved_trial;
    logic [5:0]    trial;           // 109:104
    run_length_t   run_length;      // 103:96
    epoch_t        epoch;           // 95:80
    logic [31:0]   boxcar;          // 79:48, sign-extended
    figure_t       figure;          // 47:32
    seq_t          output_time;     // 31:0, peak output t
  } record_t;

  // ---------------------------------------------------------------------------
  // Configuration from the control unit
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]                 version;
    size_code_e                 size;
    log2_t                      inputs_log2;
    log2_t                      channels_log2;
    shift_t                     power_shift;
    shift_t                     norm_shift;
    rate_t                      mean_rate;
    d0_t                        d0;
    klim_t                      klim;
    logic [JUMP_BITS-1:0]       jump;
    logic [INPUT_STOP_BITS-1:0] input_stop;
    figure_t                    thresh;
    run_length_t                run_max;
    scale_t [WIDTHS_FULL-1:0]   scales;
    logic                       enable;
  } config_t;

  // ---------------------------------------------------------------------------
  // APB registers, byte offsets
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_BITS = 12;
  localparam logic [APB_ADDR_BITS-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_BITS-1:0] REG_RUN = 12'h004;
  localparam logic [APB_ADDR_BITS-1:0] REG_LAYOUT = 12'h008;
  localparam logic [APB_ADDR_BITS-1:0] REG_PSHIFT = 12'h00C;
  localparam logic [APB_ADDR_BITS-1:0] REG_NSHIFT = 12'h010;
  localparam logic [APB_ADDR_BITS-1:0] REG_MEAN_RATE = 12'h014;
  localparam logic [APB_ADDR_BITS-1:0] REG_D0 = 12'h018;
  localparam logic [APB_ADDR_BITS-1:0] REG_KLIM = 12'h01C;
  localparam logic [APB_ADDR_BITS-1:0] REG_JUMP = 12'h020;
  localparam logic [APB_ADDR_BITS-1:0] REG_INPUT_STOP = 12'h024;
  localparam logic [APB_ADDR_BITS-1:0] REG_THRESH = 12'h028;
  localparam logic [APB_ADDR_BITS-1:0] REG_RUN_MAX = 12'h02C;
  localparam logic [APB_ADDR_BITS-1:0] REG_SCALE = 12'h030;  // six words
  localparam logic [APB_ADDR_BITS-1:0] REG_CONTROL = 12'h048;
  localparam logic [APB_ADDR_BITS-1:0] REG_COMMIT_SEQ = 12'h04C;
  localparam logic [APB_ADDR_BITS-1:0] REG_COMMAND = 12'h050;
  localparam logic [APB_ADDR_BITS-1:0] REG_STATUS = 12'h054;
  localparam logic [APB_ADDR_BITS-1:0] REG_HIGHEST = 12'h058;
  localparam logic [APB_ADDR_BITS-1:0] REG_BOUNDARY = 12'h05C;
  localparam logic [APB_ADDR_BITS-1:0] REG_NEWEST = 12'h060;
  localparam logic [APB_ADDR_BITS-1:0] REG_NEXT_OUTPUT = 12'h064;
  localparam logic [APB_ADDR_BITS-1:0] REG_EXPECT = 12'h068;
  localparam logic [APB_ADDR_BITS-1:0] REG_IRQ_STATUS = 12'h070;
  localparam logic [APB_ADDR_BITS-1:0] REG_IRQ_ENABLE = 12'h074;
  localparam logic [APB_ADDR_BITS-1:0] REG_TABLE_INDEX = 12'h080;
  localparam logic [APB_ADDR_BITS-1:0] REG_TABLE_OP = 12'h084;
  localparam logic [APB_ADDR_BITS-1:0] REG_TABLE_DATA = 12'h088;  // two words
  localparam logic [APB_ADDR_BITS-1:0] REG_COUNTER = 12'h100;  // twenty words

  localparam logic [31:0] ENGINE_ID = 32'h4444_0100;

  // Reset values
  localparam logic [31:0] RUN_RESET = 32'h0000_0102;
  localparam logic [31:0] LAYOUT_RESET = 32'h0000_0301;
  localparam logic [31:0] PSHIFT_RESET = 32'h0000_0008;
  localparam logic [31:0] NSHIFT_RESET = 32'h0000_0008;
  localparam logic [31:0] MEAN_RATE_RESET = 32'h0000_0008;
  localparam logic [31:0] D0_RESET = 32'h0000_0000;
  localparam logic [31:0] KLIM_RESET = 32'h0000_01E0;
  localparam logic [31:0] JUMP_RESET = 32'h0000_0400;
  localparam logic [31:0] INPUT_STOP_RESET = 32'h0000_0100;
  localparam logic [31:0] THRESH_RESET = 32'h0000_7FFF;
  localparam logic [31:0] RUN_MAX_RESET = 32'h0000_0020;
  localparam logic [31:0] SCALE_RESET = 32'h0000_1000;

  // COMMAND bits
  localparam int COMMAND_COMMIT = 0;
  localparam int COMMAND_REBASE = 1;
  localparam int COMMAND_CLEAR = 2;

  // STATUS bits
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_ARMED = 1;
  localparam int STATUS_H_VALID = 2;
  localparam int STATUS_CLEARED = 3;
  localparam int STATUS_REFUSED = 4;
  localparam int STATUS_LATE = 5;
  localparam int STATUS_EARLY = 6;
  localparam int STATUS_RUNNING = 7;
  localparam int STATUS_EPOCH_LSB = 16;

  // Interrupt causes, bit positions of IRQ_STATUS and IRQ_ENABLE
  localparam int CAUSE_COMMIT_DONE = 0;
  localparam int CAUSE_REFUSED = 1;
  localparam int CAUSE_LATE_COMMIT = 2;
  localparam int CAUSE_MALFORMED = 3;
  localparam int CAUSE_UNMAPPED = 4;
  localparam int CAUSE_SEQ_ERROR = 5;
  localparam int CAUSE_LATE = 6;
  localparam int CAUSE_DUPLICATE = 7;
  localparam int CAUSE_MISSING = 8;
  localparam int CAUSE_SKIP = 9;
  localparam int CAUSE_CLAMP = 10;
  localparam int CAUSE_SATURATION = 11;
  localparam int CAUSE_RECORD = 12;
  localparam int CAUSE_RECORD_DROP = 13;
  localparam int CAUSES = 14;

  // Counters, word index from REG_COUNTER
  localparam int COUNT_PACKETS_IN = 0;
  localparam int COUNT_TAKEN = 1;
  localparam int COUNT_MALFORMED = 2;
  localparam int COUNT_UNMAPPED = 3;
  localparam int COUNT_SEQ_ERROR = 4;
  localparam int COUNT_LATE = 5;
  localparam int COUNT_DUPLICATE = 6;
  localparam int COUNT_FILL = 7;
  localparam int COUNT_DISABLED = 8;
  localparam int COUNT_MISSING = 9;
  localparam int COUNT_SATURATED = 10;
  localparam int COUNT_CLAMPED = 11;
  localparam int COUNT_SKIPPED = 12;
  localparam int COUNT_RECORDS = 13;
  localparam int COUNT_RECORD_DROPS = 14;
  localparam int COUNT_LATE_COMMITS = 15;
  localparam int COUNT_REFUSED = 16;
  localparam int COUNT_EARLY_COMMITS = 17;
  localparam int COUNT_DISCARDED_BINS = 18;
  localparam int COUNT_DISCARDED_OUTPUTS = 19;
  localparam int COUNTERS = 20;

  // ---------------------------------------------------------------------------
  // Events to the counters and causes, one bundle per cycle
  // ---------------------------------------------------------------------------
  // Single-bit fields count one event, wider fields an increment in that
  // cycle. The control unit saturates every counter at 2^32 - 1.
  typedef struct packed {
    logic        packet_in;
    logic        taken;
    logic        malformed;
    logic        unmapped;
    logic        seq_error;
    logic        late;
    logic        duplicate;
    logic        fill;
    logic        disabled;
    logic [31:0] missing;
    logic [3:0]  saturated;
    logic [6:0]  clamped;
    logic [31:0] skipped;
    logic        record;
    logic        record_drop;
    logic        late_commit;
    logic        refused;
    logic        early_commit;
    logic [2:0]  discarded_bins;
    logic [31:0] discarded_outputs;
    logic        commit_done;
  } events_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
