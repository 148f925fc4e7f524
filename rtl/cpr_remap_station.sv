// =============================================================================
// cpr_remap_station.sv : station sequence G and resync
// =============================================================================

module cpr_remap_station
  import cpr_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic [4:0] jump_limit,
    input  logic       header_valid,
    input  seq_t       header_seq,
    input  logic       rebase,
    input  seq_t       rebase_seq,
    output logic       g_valid,
    output seq_t       g,
    output logic       seq_error
);

  localparam int RESYNC_BITS = $clog2(RESYNC_HEADERS + 1);

  seq_t                          resync_seq_q;
  logic        [RESYNC_BITS-1:0] resync_count_q;
  logic signed [   SEQ_BITS-1:0] limit;
  logic signed [   SEQ_BITS-1:0] g_distance;
  logic signed [   SEQ_BITS-1:0] resync_distance;
  logic                          in_range;
  logic                          resync_consistent;
  logic        [RESYNC_BITS-1:0] resync_next;
  logic                          resync_accept;
  logic                          update;

  // ---------------------------------------------------------------------------
  // Jump and resync rules
  // ---------------------------------------------------------------------------
  assign limit = SEQ_BITS'(jump_limit);
  assign g_distance = seq_diff(header_seq, g);
  assign resync_distance = seq_diff(header_seq, resync_seq_q);
  assign in_range = g_distance <= limit;
  assign resync_consistent = (resync_count_q != '0)
                          && (resync_distance >= 0)
                          && (resync_distance <= limit);
  assign resync_next = resync_consistent ? resync_count_q + 1'b1 : RESYNC_BITS'(1);
  assign resync_accept = !in_range && (resync_next == RESYNC_BITS'(RESYNC_HEADERS));
  assign update = header_valid && g_valid;
  assign seq_error = update && !in_range && !resync_accept;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // A re-base and a header never come together: the commit arms only with an
  // empty lookup pipeline.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g_valid        <= 1'b0;
      g              <= '0;
      resync_seq_q   <= '0;
      resync_count_q <= '0;
    end else if (rebase) begin
      g_valid        <= 1'b1;
      g              <= rebase_seq;
      resync_count_q <= '0;
    end else if (update) begin
      if (in_range) begin
        resync_count_q <= '0;
        if (g_distance > 0) begin
          g <= header_seq;
        end
      end else if (resync_accept) begin
        resync_count_q <= '0;
        g              <= header_seq;
      end else begin
        resync_count_q <= resync_next;
        resync_seq_q   <= header_seq;
      end
    end
  end

endmodule
