// =============================================================================
// cpr_tb_bind.sv : protocol checkers bound to the top-level ports
// =============================================================================

bind cpr_top cpr_axis_check #(
    .BLOCK_DRIVES_VALID(1'b0)
) u_check_s0 (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s0_axis_tvalid),
    .tready(s0_axis_tready),
    .tdata (s0_axis_tdata),
    .tkeep (s0_axis_tkeep),
    .tlast (s0_axis_tlast)
);

bind cpr_top cpr_axis_check #(
    .BLOCK_DRIVES_VALID(1'b0)
) u_check_s1 (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s1_axis_tvalid),
    .tready(s1_axis_tready),
    .tdata (s1_axis_tdata),
    .tkeep (s1_axis_tkeep),
    .tlast (s1_axis_tlast)
);

bind cpr_top cpr_axis_check #(
    .BLOCK_DRIVES_VALID(1'b0)
) u_check_s2 (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s2_axis_tvalid),
    .tready(s2_axis_tready),
    .tdata (s2_axis_tdata),
    .tkeep (s2_axis_tkeep),
    .tlast (s2_axis_tlast)
);

bind cpr_top cpr_axis_check #(
    .BLOCK_DRIVES_VALID(1'b0)
) u_check_s3 (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s3_axis_tvalid),
    .tready(s3_axis_tready),
    .tdata (s3_axis_tdata),
    .tkeep (s3_axis_tkeep),
    .tlast (s3_axis_tlast)
);

bind cpr_top cpr_axis_check #(
    .BLOCK_DRIVES_VALID(1'b1)
) u_check_m0 (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m0_axis_tvalid),
    .tready(m0_axis_tready),
    .tdata (m0_axis_tdata),
    .tkeep (m0_axis_tkeep),
    .tlast (m0_axis_tlast)
);

bind cpr_top cpr_axis_check #(
    .BLOCK_DRIVES_VALID(1'b1)
) u_check_m1 (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m1_axis_tvalid),
    .tready(m1_axis_tready),
    .tdata (m1_axis_tdata),
    .tkeep (m1_axis_tkeep),
    .tlast (m1_axis_tlast)
);

bind cpr_top cpr_axis_check #(
    .BLOCK_DRIVES_VALID(1'b1)
) u_check_m2 (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m2_axis_tvalid),
    .tready(m2_axis_tready),
    .tdata (m2_axis_tdata),
    .tkeep (m2_axis_tkeep),
    .tlast (m2_axis_tlast)
);

bind cpr_top cpr_axis_check #(
    .BLOCK_DRIVES_VALID(1'b1)
) u_check_m3 (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m3_axis_tvalid),
    .tready(m3_axis_tready),
    .tdata (m3_axis_tdata),
    .tkeep (m3_axis_tkeep),
    .tlast (m3_axis_tlast)
);

bind cpr_top cpr_apb_check u_check_apb (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .pready (pready),
    .prdata (prdata),
    .pslverr(pslverr),
    .irq    (irq)
);
