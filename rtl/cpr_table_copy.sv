// =============================================================================
// cpr_table_copy.sv : dirty vector and copy-back scheduler
// =============================================================================

module cpr_table_copy #(
    parameter int ENTRIES = 1024
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       mark_valid,
    input  logic [$clog2(ENTRIES)-1:0] mark_index,
    input  logic                       run,
    input  logic                       port_free,
    output logic                       read_valid,
    output logic [$clog2(ENTRIES)-1:0] read_index,
    output logic                       write_valid,
    output logic [$clog2(ENTRIES)-1:0] write_index,
    output logic                       idle
);

  localparam int INDEX_BITS = $clog2(ENTRIES);
  localparam int WORD_BITS = (ENTRIES >= 64) ? 32 : ENTRIES / 2;
  localparam int BIT_INDEX_BITS = $clog2(WORD_BITS);
  localparam int WORDS = ENTRIES / WORD_BITS;
  localparam int WORD_INDEX_BITS = $clog2(WORDS);
  localparam logic [WORD_BITS-1:0] LOWEST_BIT = 1;

  typedef logic [INDEX_BITS-1:0] index_t;

  function automatic logic [BIT_INDEX_BITS-1:0] first_bit(input logic [WORD_BITS-1:0] bits);
    first_bit = '0;
    for (int position = WORD_BITS - 1; position >= 0; position--) begin
      if (bits[position]) begin
        first_bit = BIT_INDEX_BITS'(position);
      end
    end
  endfunction

  function automatic logic [WORD_INDEX_BITS-1:0] first_word(input logic [WORDS-1:0] words);
    first_word = '0;
    for (int position = WORDS - 1; position >= 0; position--) begin
      if (words[position]) begin
        first_word = WORD_INDEX_BITS'(position);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Dirty vector
  // ---------------------------------------------------------------------------
  logic   [      WORD_BITS-1:0] dirty_q     [WORDS];
  logic   [          WORDS-1:0] word_dirty;
  logic   [WORD_INDEX_BITS-1:0] found_word;
  logic   [ BIT_INDEX_BITS-1:0] found_bit;
  index_t                       found_index;
  logic                         found_valid;
  logic                         load;

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      word_dirty[word] = |dirty_q[word];
    end
  end

  assign found_word  = first_word(word_dirty);
  assign found_bit   = first_bit(dirty_q[found_word]);
  assign found_index = {found_word, found_bit};
  assign found_valid = |word_dirty;

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    logic [WORD_BITS-1:0] set_bits;
    logic [WORD_BITS-1:0] clear_bits;

    assign set_bits = (mark_valid && (mark_index[INDEX_BITS-1:BIT_INDEX_BITS] == WORD_INDEX_BITS'(word)))
                    ? LOWEST_BIT << mark_index[BIT_INDEX_BITS-1:0]
                    : '0;
    assign clear_bits = (load && (found_word == WORD_INDEX_BITS'(word)))
                      ? LOWEST_BIT << found_bit
                      : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dirty_q[word] <= '0;
      end else if ((set_bits | clear_bits) != '0) begin
        dirty_q[word] <= (dirty_q[word] & ~clear_bits) | set_bits;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pending entry, read of the active copy, write of the shadow
  // ---------------------------------------------------------------------------
  logic   pending_valid_q;
  index_t pending_index_q;
  logic   write_valid_q;
  index_t write_index_q;

  assign read_valid = run && pending_valid_q && port_free;
  assign load = run && found_valid && (!pending_valid_q || read_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
      write_valid_q   <= 1'b0;
    end else begin
      if (load) begin
        pending_valid_q <= 1'b1;
      end else if (read_valid) begin
        pending_valid_q <= 1'b0;
      end
      write_valid_q <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      pending_index_q <= found_index;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      write_index_q <= pending_index_q;
    end
  end

  assign read_index = pending_index_q;
  assign write_valid = write_valid_q;
  assign write_index = write_index_q;
  assign idle = !found_valid && !pending_valid_q && !write_valid_q;

endmodule
