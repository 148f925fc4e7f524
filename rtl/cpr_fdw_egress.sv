// =============================================================================
// cpr_fdw_egress.sv : output header rewrite and AXI4-Stream master
// =============================================================================

module cpr_fdw_egress
  import cpr_fdw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    cpr_fdw_stream_if.sink in,

    output logic  m_axis_tvalid,
    input  logic  m_axis_tready,
    output beat_t m_axis_tdata,
    output keep_t m_axis_tkeep,
    output logic  m_axis_tlast,

    output logic packet_out,
    output logic idle
);

  localparam int CHECKSUM_WORD = HDR_CHECKSUM_BYTE / 2;
  localparam int TOTAL_BITS = 16 + $clog2(HDR_WORDS);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  beat_t                  marked_header;
  beat_t                  rewritten_header;
  beat_t                  next_data;
  logic  [TOTAL_BITS-1:0] total;
  logic  [          16:0] folded_once;
  logic  [          15:0] folded;

  logic                   in_taken;
  logic                   out_taken;
  logic                   out_load;
  logic                   out_shown;
  logic                   first_beat_ready;

  logic                   out_valid;
  beat_t                  out_data;
  logic                   out_header;
  logic                   out_last;
  logic                   skid_valid;
  beat_t                  skid_data;
  logic                   skid_header;
  logic                   skid_last;

  // ---------------------------------------------------------------------------
  // Header rewrite
  // ---------------------------------------------------------------------------
  always_comb begin
    marked_header = in.data;
    marked_header[8*HDR_ENGINE_FLAGS_BYTE+FLAG_WEIGHTED_BIT] = 1'b1;
    marked_header[8*HDR_WEIGHT_EPOCH_BYTE+:8] = in.epoch[15:8];
    marked_header[8*(HDR_WEIGHT_EPOCH_BYTE+1)+:8] = in.epoch[7:0];
    marked_header[8*HDR_CHECKSUM_BYTE+:16] = '0;
  end

  always_comb begin
    total = '0;
    for (int word = 0; word < HDR_WORDS; word++) begin
      if (word != CHECKSUM_WORD) begin
        total = total + TOTAL_BITS'(header_word(marked_header, word));
      end
    end
  end

  assign folded_once = 17'(total[15:0]) + 17'(total[TOTAL_BITS-1:16]);
  assign folded      = folded_once[15:0] + 16'(folded_once[16]);

  always_comb begin
    rewritten_header = marked_header;
    rewritten_header[8*HDR_CHECKSUM_BYTE+:8] = ~folded[15:8];
    rewritten_header[8*(HDR_CHECKSUM_BYTE+1)+:8] = ~folded[7:0];
  end

  assign next_data        = in.header ? rewritten_header : in.data;

  // ---------------------------------------------------------------------------
  // Output register and skid entry
  // ---------------------------------------------------------------------------
  // in.ready comes from the skid entry alone, so it is a register output. The
  // skid entry fills only when the output holds a beat that is not taken.
  // A header is shown only once its first payload beat has reached the
  // egress, so the packet leaves without gaps when its weights come one per
  // cycle. tvalid therefore takes the lanes output register through two
  // gates, because a release one cycle later would cost a cycle between
  // back-to-back packets. The first payload beat is never a header, because
  // every packet that leaves has P payload beats.
  assign first_beat_ready = skid_valid || (in.valid && !in.header);
  assign out_shown        = out_valid && (!out_header || first_beat_ready);

  assign in.ready         = !skid_valid;
  assign in_taken         = in.valid && !skid_valid;
  assign out_taken        = out_shown && m_axis_tready;
  assign out_load         = out_taken || !out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid <= skid_valid || in_taken;
      end
      if (out_load) begin
        skid_valid <= 1'b0;
      end else if (in_taken) begin
        skid_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && skid_valid) begin
      out_data   <= skid_data;
      out_header <= skid_header;
      out_last   <= skid_last;
    end else if (out_load && in_taken) begin
      out_data   <= next_data;
      out_header <= in.header;
      out_last   <= in.last;
    end
    if (!out_load && in_taken) begin
      skid_data   <= next_data;
      skid_header <= in.header;
      skid_last   <= in.last;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign m_axis_tvalid = rst_n && out_shown;
  assign m_axis_tdata  = out_data;
  assign m_axis_tkeep  = '1;
  assign m_axis_tlast  = out_valid && out_last;

  assign packet_out    = out_taken && out_last;
  assign idle          = !out_valid && !skid_valid;

endmodule
