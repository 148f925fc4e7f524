// =============================================================================
// cpr_axis_check.sv : AXI4-Stream protocol assertions at one block port
// =============================================================================

module cpr_axis_check #(
    parameter bit BLOCK_DRIVES_VALID = 1'b1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         tvalid,
    input logic         tready,
    input logic [255:0] tdata,
    input logic [ 31:0] tkeep,
    input logic         tlast
);

  // ---------------------------------------------------------------------------
  // Handshake rules for both directions
  // ---------------------------------------------------------------------------
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ));

  if (BLOCK_DRIVES_VALID) begin : g_master

    // Packet framing from the size code of the header beat
    logic in_packet;
    int   beats;
    int   expected;
    int   beat_now;
    int   expected_now;

    assign beat_now     = in_packet ? beats + 1 : 1;
    assign expected_now = in_packet ? expected : 1 + (8 << tdata[25:24]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_packet <= 1'b0;
        beats     <= 0;
        expected  <= 0;
      end else if (tvalid && tready) begin
        in_packet <= !tlast;
        beats     <= beat_now;
        expected  <= expected_now;
      end
    end

    // The sink drives tready inverted up to the falling edge and final after
    // it, so outputs sampled at both points differ only through a path from
    // tready
    logic         middle_reset;
    logic         middle_valid;
    logic [255:0] middle_data;
    logic [ 31:0] middle_keep;
    logic         middle_last;

    always @(negedge clk) begin
      middle_reset <= rst_n;
      middle_valid <= tvalid;
      middle_data  <= tdata;
      middle_keep  <= tkeep;
      middle_last  <= tlast;
    end

    a_ready_independent :
    assert property (@(posedge clk) disable iff (!rst_n)
      middle_reset |-> tvalid === middle_valid && tdata === middle_data &&
      tkeep === middle_keep && tlast === middle_last);

    a_reset_idle :
    assert property (@(posedge clk) !rst_n |-> !tvalid);

    a_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid));

    a_beat_known :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
        {tdata, tkeep, tlast}
    ));

    a_keep_full :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> &tkeep);

    a_idle_data :
    assert property (@(posedge clk) disable iff (!rst_n) !tvalid && $past(
        rst_n
    ) |-> $stable(
        tdata
    ));

    a_packet_unbroken :
    assert property (@(posedge clk) disable iff (!rst_n) in_packet |-> tvalid);

    a_size_code :
    assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !in_packet |-> tdata[25:24] != 2'd3);

    a_tlast_placed :
    assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && tready && tdata[25:24] != 2'd3 |-> tlast == (beat_now == expected_now));

  end else begin : g_slave

    a_reset_no_ready :
    assert property (@(posedge clk) !rst_n |-> !tready);

    a_ready_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tready));

  end

endmodule
