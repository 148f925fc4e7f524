// =============================================================================
// cpr_axis_sink.sv : AXI4-Stream sink, monitor and packet logger
// =============================================================================

module cpr_axis_sink
  import cpr_tb_pkg::*;
#(
    parameter int PORT        = 0,
    // Engine output: no port in the log, gaps inside a packet allowed and
    // logged, tvalid gated by rst_n
    parameter bit SINGLE_PORT = 0
) (
    input logic                           clk,
    input logic                           rst_n,
    input int                             cycle,
    input logic                           dump,
    input ready_mode_e                    ready_mode,
    input int                             ready_percent,
    input logic        [            31:0] ready_seed,
    input logic        [PATTERN_BITS-1:0] ready_pattern,
    input int                             ready_length,
    input logic                           ready_load,

    input  logic         tvalid,
    output logic         tready,
    input  beat_t        tdata,
    input  logic  [31:0] tkeep,
    input  logic         tlast,

    output logic handshake,
    output logic busy,
    output int   packets_received
);

  string        name;
  bit           in_packet;
  beat_t        header;
  int           first_cycle;
  int           beats;
  int           expected_beats;
  logic  [31:0] crc;
  string        payload_text;
  int           gaps;
  bit           last_ready;
  logic  [31:0] random_state;
  int           pattern_phase;
  logic         ready_final;
  logic         middle_reset;
  logic         middle_valid;
  beat_t        middle_data;
  logic  [31:0] middle_keep;
  logic         middle_last;
  bit           stalled;
  beat_t        stalled_data;
  logic  [31:0] stalled_keep;
  logic         stalled_last;

  initial begin
    name             = SINGLE_PORT ? "m_axis" : $sformatf("output %0d", PORT);
    in_packet        = 0;
    header           = '0;
    first_cycle      = 0;
    beats            = 0;
    expected_beats   = 0;
    crc              = '0;
    payload_text     = "";
    gaps             = 0;
    last_ready       = 0;
    random_state     = 32'h1;
    pattern_phase    = 0;
    ready_final      = 1'b0;
    middle_reset     = 1'b0;
    middle_valid     = 1'b0;
    middle_data      = '0;
    middle_keep      = '0;
    middle_last      = 1'b0;
    stalled          = 0;
    stalled_data     = '0;
    stalled_keep     = '0;
    stalled_last     = 1'b0;
    packets_received = 0;
    tready           = 1'b0;
    handshake        = 1'b0;
    busy             = 1'b0;
  end

  function automatic void close_packet(int last_cycle);
    if (SINGLE_PORT) begin
      log_line($sformatf(
               "out %0d %0d %0d %s %08h", first_cycle, last_cycle, beats, header_hex(header), ~crc
               ));
    end else begin
      log_line($sformatf(
               "out %0d %0d %0d %0d %s %08h",
               PORT,
               first_cycle,
               last_cycle,
               beats,
               header_hex(
                   header
               ),
               ~crc
               ));
    end
    if (dump) log_line($sformatf("payload %0d %s", first_cycle, payload_text));
    if (SINGLE_PORT && gaps != 0 && last_cycle >= 0)
      log_line($sformatf("outgap %0d %0d", first_cycle, gaps));
    in_packet = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // One edge: protocol checks, packet capture, next tready
  // ---------------------------------------------------------------------------
  /* verilator lint_off BLKSEQ */  // model state updates in order within one edge
  always @(posedge clk) begin
    bit moved;

    // tvalid is gated by rst_n, so it is checked from the first edge of a reset
    moved = 0;
    if (!rst_n) begin
      if (SINGLE_PORT && tvalid !== 1'b0)
        violation(cycle, $sformatf("%s: tvalid not low in reset", name));
      if (in_packet) close_packet(-1);
      stalled = 0;
    end else begin

      // tready was the opposite of its final value in the first half of the
      // cycle, so any change here is a path from tready to the outputs
      if (middle_reset === 1'b1 && tvalid !== middle_valid) begin
        violation(cycle, $sformatf("%s: tvalid follows tready within the cycle", name));
      end else if (middle_reset === 1'b1 && (tdata !== middle_data || tkeep !== middle_keep ||
                                             tlast !== middle_last)) begin
        violation(cycle, $sformatf("%s: beat follows tready within the cycle", name));
      end

      if (tvalid !== 1'b0 && tvalid !== 1'b1) begin
        violation(cycle, $sformatf("%s: tvalid unknown", name));
      end else if (stalled && tvalid !== 1'b1) begin
        violation(cycle, $sformatf("%s: tvalid dropped while stalled", name));
      end else if (stalled && (tdata !== stalled_data || tkeep !== stalled_keep ||
                               tlast !== stalled_last)) begin
        violation(cycle, $sformatf("%s: beat changed while stalled", name));
      end

      // A gap is a cycle without tvalid after a cycle with tready high
      if (in_packet && tvalid !== 1'b1) begin
        if (!SINGLE_PORT) violation(cycle, $sformatf("%s: tvalid low inside a packet", name));
        if (last_ready) gaps++;
      end

      moved = (tvalid === 1'b1) && (tready === 1'b1);
      if (moved) begin
        if (tkeep !== '1) violation(cycle, $sformatf("%s: tkeep %08h", name, tkeep));
        if ($isunknown({tdata, tlast})) violation(cycle, $sformatf("%s: beat unknown", name));

        // Header beat
        if (!in_packet) begin
          in_packet    = 1;
          header       = tdata;
          first_cycle  = cycle;
          beats        = 1;
          crc          = '1;
          payload_text = "";
          gaps         = 0;
          if (!header_checksum_ok(tdata)) begin
            violation(cycle, $sformatf("%s: header checksum sum %04h", name, header_sum(tdata)));
          end
          if (tdata[25:24] === 2'd3) begin
            violation(cycle, $sformatf("%s: header size code 3", name));
            expected_beats = 0;
          end else begin
            expected_beats = 1 + payload_beats(tdata[25:24]);
          end
        end else begin
          crc = crc_beat(crc, tdata);
          if (dump) payload_text = {payload_text, header_hex(tdata)};
          beats++;
        end

        if (expected_beats != 0 && beats == expected_beats + 1) begin
          violation(cycle, $sformatf("%s: no tlast on beat %0d", name, expected_beats));
        end
        if (tlast === 1'b1) begin
          if (expected_beats != 0 && beats < expected_beats) begin
            violation(cycle, $sformatf("%s: tlast on beat %0d of %0d", name, beats, expected_beats
                      ));
          end
          close_packet(cycle);
          packets_received <= packets_received + 1;
        end
      end

      last_ready   = (tready === 1'b1);
      stalled      = (tvalid === 1'b1) && (tready !== 1'b1);
      stalled_data = tdata;
      stalled_keep = tkeep;
      stalled_last = tlast;
    end

    // Next tready, driven inverted until the falling edge
    if (ready_load) begin
      random_state  = random_seed(ready_seed);
      pattern_phase = 0;
    end
    case (ready_mode)
      READY_OFF: ready_final = 1'b0;
      READY_RANDOM: begin
        random_state = next_random(random_state);
        ready_final  = (random_state % 100) < 32'(ready_percent);
      end
      READY_PATTERN: begin
        ready_final   = ready_pattern[pattern_phase];
        pattern_phase = (pattern_phase + 1 < ready_length) ? pattern_phase + 1 : 0;
      end
      default:   ready_final = 1'b1;
    endcase
    tready    <= !ready_final;

    handshake <= moved;
    busy      <= in_packet || (tvalid === 1'b1);
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Falling edge: outputs under the inverted tready, then the final tready
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    middle_reset <= rst_n;
    middle_valid <= tvalid;
    middle_data  <= tdata;
    middle_keep  <= tkeep;
    middle_last  <= tlast;
    tready       <= ready_final;
  end

endmodule
