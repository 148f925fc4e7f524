// =============================================================================
// cpr_fdw_pkg.sv : weighting engine widths, fields and types
// =============================================================================

package cpr_fdw_pkg;

  // The package holds the whole field and register set, which software and
  // testbenches share, so not every constant has a reader in the RTL.
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int BEAT_BITS = 256;
  localparam int BEAT_BYTES = 32;
  localparam int LANES = 8;
  localparam int SAMPLE_BITS = 16;
  localparam int SOURCE_BITS = 4;
  localparam int GROUP_BITS = 6;
  localparam int MAP_ENTRIES = 1024;
  localparam int MAP_INDEX_BITS = SOURCE_BITS + GROUP_BITS;
  localparam int ANTENNAS = 256;
  localparam int ANTENNA_BITS = 8;
  localparam int CHANNEL_BITS = 5;
  localparam int LOG2_BITS = 3;
  localparam int PAYLOAD_BEATS_MAX = 32;
  localparam int BEAT_INDEX_BITS = 5;
  localparam int SEQ_BITS = 32;
  localparam int EPOCH_BITS = 16;
  localparam int BACK_LIMIT = 4096;
  localparam int DATA_FIFO_DEPTH = 32;
  localparam int WEIGHT_FIFO_DEPTH = 32;
  // Payload beat descriptor in to weight FIFO push, at most
  localparam int WEIGHT_PATH_LATENCY = 22;

  // ---------------------------------------------------------------------------
  // Arithmetic widths and units
  // ---------------------------------------------------------------------------
  // Delay in units of 2^-52 s, rate in 2^-60 s per slice, frequency in
  // 2^-10 Hz, phase in 2^-32 turn, gain in 2^-16.
  localparam int DELAY_BITS = 44;
  localparam int RATE_BITS = 32;
  localparam int RATE_FRACTION_BITS = 8;
  localparam int DELAY_SUM_BITS = 66;
  localparam int FREQUENCY_BITS = 40;
  localparam int CHANNEL_STEP_BITS = 32;
  localparam int SKY_FREQUENCY_BITS = 42;
  localparam int PRODUCT_TURN_BITS = 62;
  localparam int PHASE_BITS = 32;
  localparam int GAIN_BITS = 16;
  localparam int UNIT_BITS = 18;
  localparam int WEIGHT_BITS = 18;
  localparam int SHIFT_BITS = 5;
  localparam int LAG_BITS = 16;
  localparam int JUMP_BITS = 24;
  localparam int IDLE_BITS = 24;
  localparam int INPUT_STOP_BITS = 16;

  typedef logic [INPUT_STOP_BITS-1:0] input_stop_t;

  // Quarter-wave table: 1,025 entries of round(2^17 sin(k pi / 2048))
  localparam int QUARTER_INDEX_BITS = 10;
  localparam int QUARTER_RESIDUAL_BITS = 20;
  localparam int UNIT_SCALE_BITS = 17;
  localparam int UNIT_MAX = (1 << UNIT_SCALE_BITS) - 1;
  localparam int STEP_ANGLE_BITS = 19;
  // round(2 pi 2^16), radians per turn at the residual scale
  localparam int TWO_PI_SCALED = 411775;
  localparam int STEP_ANGLE_SHIFT = 20;
  localparam int CORRECTION_SHIFT = 28;

  typedef logic [BEAT_BITS-1:0] beat_t;
  typedef logic [BEAT_BYTES-1:0] keep_t;
  typedef logic [SOURCE_BITS-1:0] source_t;
  typedef logic [GROUP_BITS-1:0] group_t;
  typedef logic [MAP_INDEX_BITS-1:0] map_index_t;
  typedef logic [ANTENNA_BITS-1:0] antenna_t;
  typedef logic [CHANNEL_BITS-1:0] channel_t;
  typedef logic [BEAT_INDEX_BITS-1:0] beat_index_t;
  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [EPOCH_BITS-1:0] epoch_t;
  typedef logic signed [DELAY_BITS-1:0] delay_t;
  typedef logic signed [RATE_BITS-1:0] rate_t;
  typedef logic [FREQUENCY_BITS-1:0] frequency_t;
  typedef logic signed [CHANNEL_STEP_BITS-1:0] channel_step_t;
  typedef logic signed [SKY_FREQUENCY_BITS-1:0] sky_frequency_t;
  typedef logic [PHASE_BITS-1:0] phase_t;
  typedef logic [GAIN_BITS-1:0] gain_t;
  typedef logic signed [WEIGHT_BITS-1:0] weight_part_t;
  typedef logic [SHIFT_BITS-1:0] shift_t;
  typedef logic [LOG2_BITS-1:0] log2_t;

  typedef struct packed {
    weight_part_t re;
    weight_part_t im;
  } weight_t;

  // ---------------------------------------------------------------------------
  // Packet header, first beat, byte 0 in tdata[7:0]
  // ---------------------------------------------------------------------------
  // Multi-byte fields are big-endian, as in the router's output header.
  localparam int HDR_VERSION_BYTE = 0;
  localparam int HDR_SOURCE_BYTE = 1;  // bits 3:0
  localparam int HDR_GROUP_BYTE = 2;  // bits 5:0
  localparam int HDR_SIZE_BYTE = 3;  // bits 1:0
  localparam int HDR_SEQ_BYTE = 4;  // bytes 4..7
  localparam int HDR_FLAGS_BYTE = 8;
  localparam int HDR_ENGINE_FLAGS_BYTE = 9;  // bit 0 weighted, output only
  localparam int HDR_CHECKSUM_BYTE = 10;  // bytes 10..11
  localparam int HDR_WEIGHT_EPOCH_BYTE = 16;  // bytes 16..17, output only
  localparam int HDR_WORDS = 16;
  localparam int FLAG_WEIGHTED_BIT = 0;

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
    antenna_t   first_antenna;
    frequency_t frequency;
  } map_entry_t;

  typedef struct packed {
    gain_t  gain;
    phase_t phase;
    seq_t   reference_seq;
    rate_t  rate;
    delay_t delay;
  } model_entry_t;

  localparam int MAP_ENTRY_BITS = $bits(map_entry_t);
  localparam int MODEL_ENTRY_BITS = $bits(model_entry_t);
  localparam int TABLE_DATA_WORDS = 6;

  // ---------------------------------------------------------------------------
  // Lookup results
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LOOKUP_ACCEPTED  = 2'd0,
    LOOKUP_SEQ_ERROR = 2'd1,
    LOOKUP_STALE     = 2'd2,
    LOOKUP_UNMAPPED  = 2'd3
  } lookup_result_e;

  // Request in cycle t, response in cycle t + LOOKUP_LATENCY
  localparam int LOOKUP_LATENCY = 3;
  // Model read request in cycle t, entry in cycle t + MODEL_LATENCY
  localparam int MODEL_LATENCY = 2;

  // ---------------------------------------------------------------------------
  // Configuration from the control unit
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]           version;
    size_code_e           size;
    log2_t                antennas_log2;
    log2_t                channels_log2;
    shift_t               shift;
    channel_step_t        channel_step;
    logic [LAG_BITS-1:0]  lag;
    logic [JUMP_BITS-1:0] jump;
    logic [IDLE_BITS-1:0] idle;
  } config_t;

  // ---------------------------------------------------------------------------
  // APB registers, byte offsets
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_BITS = 12;
  localparam logic [APB_ADDR_BITS-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_BITS-1:0] REG_RUN = 12'h004;
  localparam logic [APB_ADDR_BITS-1:0] REG_LAYOUT = 12'h008;
  localparam logic [APB_ADDR_BITS-1:0] REG_SHIFT = 12'h00C;
  localparam logic [APB_ADDR_BITS-1:0] REG_CHANNEL_STEP = 12'h010;
  localparam logic [APB_ADDR_BITS-1:0] REG_LAG = 12'h014;
  localparam logic [APB_ADDR_BITS-1:0] REG_JUMP = 12'h018;
  localparam logic [APB_ADDR_BITS-1:0] REG_IDLE = 12'h01C;
  localparam logic [APB_ADDR_BITS-1:0] REG_COMMIT_SEQ = 12'h020;
  localparam logic [APB_ADDR_BITS-1:0] REG_COMMAND = 12'h024;
  localparam logic [APB_ADDR_BITS-1:0] REG_STATUS = 12'h028;
  localparam logic [APB_ADDR_BITS-1:0] REG_HIGHEST = 12'h02C;
  localparam logic [APB_ADDR_BITS-1:0] REG_BOUNDARY = 12'h030;
  localparam logic [APB_ADDR_BITS-1:0] REG_INPUT_STOP = 12'h034;
  localparam logic [APB_ADDR_BITS-1:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [APB_ADDR_BITS-1:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [APB_ADDR_BITS-1:0] REG_TABLE_INDEX = 12'h080;
  localparam logic [APB_ADDR_BITS-1:0] REG_TABLE_OP = 12'h084;
  localparam logic [APB_ADDR_BITS-1:0] REG_TABLE_DATA = 12'h090;  // six words
  localparam logic [APB_ADDR_BITS-1:0] REG_COUNTER = 12'h100;  // ten words

  localparam logic [31:0] ENGINE_ID = 32'h4644_0100;

  // Interrupt causes, bit positions of IRQ_STATUS and IRQ_ENABLE
  localparam int CAUSE_COMMIT_DONE = 0;
  localparam int CAUSE_REFUSED = 1;
  localparam int CAUSE_LATE_COMMIT = 2;
  localparam int CAUSE_MALFORMED = 3;
  localparam int CAUSE_SEQ_ERROR = 4;
  localparam int CAUSE_UNMAPPED = 5;
  localparam int CAUSE_STALE = 6;
  localparam int CAUSE_RANGE = 7;
  localparam int CAUSE_SATURATION = 8;
  localparam int CAUSE_INPUT_STOP = 9;
  localparam int CAUSES = 10;

  // Counters, word index from REG_COUNTER
  localparam int COUNT_PACKETS_IN = 0;
  localparam int COUNT_PACKETS_OUT = 1;
  localparam int COUNT_MALFORMED = 2;
  localparam int COUNT_SEQ_ERROR = 3;
  localparam int COUNT_UNMAPPED = 4;
  localparam int COUNT_STALE = 5;
  localparam int COUNT_RANGE = 6;
  localparam int COUNT_SATURATED = 7;
  localparam int COUNT_LATE_COMMIT = 8;
  localparam int COUNT_REFUSED = 9;
  localparam int COUNTERS = 10;

  // Table operations of REG_TABLE_OP
  typedef enum logic [1:0] {
    TABLE_OP_NONE        = 2'd0,
    TABLE_OP_WRITE       = 2'd1,
    TABLE_OP_READ_ACTIVE = 2'd2,
    TABLE_OP_READ_SHADOW = 2'd3
  } table_op_e;

  /* verilator lint_on UNUSEDPARAM */

endpackage
