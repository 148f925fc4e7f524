// =============================================================================
// cpr_egress_header.sv : output header rewrite and checksum
// =============================================================================

module cpr_egress_header
  import cpr_pkg::*;
#(
    parameter int INDEX_BITS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                        start,
    input logic       [INDEX_BITS-1:0] start_index,
    input logic                        start_fill,
    input slot_t                       start_slot,
    input seq_t                        start_seq,
    /* verilator lint_off UNUSEDSIGNAL */  // attached and port are not part of the header
    input route_t                      start_route,
    /* verilator lint_on UNUSEDSIGNAL */
    input epoch_t                      start_epoch,
    input size_code_e                  size_code,
    input logic       [           7:0] version,

    output slot_t       flags_slot,
    input  user_flags_t flags,

    output logic                   write_valid,
    output logic  [INDEX_BITS-1:0] write_index,
    output beat_t                  write_data
);

  localparam int SUM_BITS = 20;

  typedef logic [INDEX_BITS-1:0] index_t;

  // ---------------------------------------------------------------------------
  // Stage 1: capture
  // ---------------------------------------------------------------------------
  logic             capture_valid;
  index_t           capture_index;
  logic             capture_fill;
  slot_t            capture_slot;
  seq_t             capture_seq;
  source_t          capture_source;
  group_t           capture_group;
  node_t            capture_dest;
  epoch_t           capture_epoch;
  size_code_e       capture_size;
  logic       [7:0] capture_version;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
    end else begin
      capture_valid <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      capture_index   <= start_index;
      capture_fill    <= start_fill;
      capture_slot    <= start_slot;
      capture_seq     <= start_seq;
      capture_source  <= start_route.source;
      capture_group   <= start_route.group;
      capture_dest    <= start_route.dest;
      capture_epoch   <= start_epoch;
      capture_size    <= size_code;
      capture_version <= version;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: fields and word sum
  // ---------------------------------------------------------------------------
  // The flags lookup is driven from the captured slot, so the buffer's flag
  // multiplexer does not sit on the path from the release response.
  header_t                fields;
  beat_t                  fields_beat;
  logic    [SUM_BITS-1:0] fields_sum;

  assign flags_slot = capture_slot;

  always_comb begin
    fields            = '0;
    fields.version    = capture_version;
    fields.source     = capture_source;
    fields.group      = capture_group;
    fields.size_code  = capture_size;
    fields.seq        = capture_seq;
    fields.fill       = capture_fill;
    fields.user_flags = capture_fill ? '0 : flags;
    fields.dest       = capture_dest;
    fields.epoch      = capture_epoch;
    fields_beat       = header_pack(fields);
    fields_sum        = '0;
    for (int word = 0; word < HDR_WORDS; word++) begin
      fields_sum = fields_sum + SUM_BITS'(header_word(fields_beat, word));
    end
  end

  logic                   sum_valid;
  index_t                 sum_index;
  header_t                sum_fields;
  logic    [SUM_BITS-1:0] sum_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= capture_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid) begin
      sum_index  <= capture_index;
      sum_fields <= fields;
      sum_total  <= fields_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: fold and pack
  // ---------------------------------------------------------------------------
  logic    [16:0] fold_once;
  logic    [15:0] fold_twice;
  header_t        final_fields;

  always_comb begin
    fold_once             = {1'b0, sum_total[15:0]} + 17'(sum_total[SUM_BITS-1:16]);
    fold_twice            = fold_once[15:0] + 16'(fold_once[16]);
    final_fields          = sum_fields;
    final_fields.checksum = ~fold_twice;
  end

  assign write_valid = sum_valid;
  assign write_index = sum_index;
  assign write_data  = header_pack(final_fields);

endmodule
