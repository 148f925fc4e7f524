// =============================================================================
// cpr_dd_header_check.sv : input header checksum, version and size
// =============================================================================

module cpr_dd_header_check
  import cpr_dd_pkg::*;
(
    input beat_t            header,
    input logic       [7:0] version,
    input size_code_e       size,

    output logic header_ok
);

  localparam int TOTAL_BITS = 16 + $clog2(HDR_WORDS);

  logic [TOTAL_BITS-1:0] total;
  logic [          16:0] folded_once;
  logic [          15:0] folded;
  logic                  checksum_ok;
  logic                  version_ok;
  logic                  size_ok;
  logic [           1:0] size_field;

  // ---------------------------------------------------------------------------
  // Ones-complement sum
  // ---------------------------------------------------------------------------
  always_comb begin
    total = '0;
    for (int word = 0; word < HDR_WORDS; word++) begin
      total = total + TOTAL_BITS'(header_word(header, word));
    end
  end

  // Two folds absorb every end-around carry of sixteen words
  assign folded_once = 17'(total[15:0]) + 17'(total[TOTAL_BITS-1:16]);
  assign folded      = folded_once[15:0] + 16'(folded_once[16]);

  // ---------------------------------------------------------------------------
  // Field checks
  // ---------------------------------------------------------------------------
  assign size_field  = header[8*HDR_SIZE_BYTE+:2];
  assign checksum_ok = folded == 16'hFFFF;
  assign version_ok  = beat_byte(header, HDR_VERSION_BYTE) == version;
  assign size_ok     = (size_field == size) && (size_field != SIZE_NONE);

  assign header_ok   = checksum_ok && version_ok && size_ok;

endmodule
