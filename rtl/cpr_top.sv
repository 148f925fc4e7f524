// =============================================================================
// cpr_top.sv : Campobasso-PR four-port router, flat ports
// =============================================================================

module cpr_top
  import cpr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         s0_axis_tvalid,
    output logic         s0_axis_tready,
    input  logic [255:0] s0_axis_tdata,
    input  logic [ 31:0] s0_axis_tkeep,
    input  logic         s0_axis_tlast,

    input  logic         s1_axis_tvalid,
    output logic         s1_axis_tready,
    input  logic [255:0] s1_axis_tdata,
    input  logic [ 31:0] s1_axis_tkeep,
    input  logic         s1_axis_tlast,

    input  logic         s2_axis_tvalid,
    output logic         s2_axis_tready,
    input  logic [255:0] s2_axis_tdata,
    input  logic [ 31:0] s2_axis_tkeep,
    input  logic         s2_axis_tlast,

    input  logic         s3_axis_tvalid,
    output logic         s3_axis_tready,
    input  logic [255:0] s3_axis_tdata,
    input  logic [ 31:0] s3_axis_tkeep,
    input  logic         s3_axis_tlast,

    output logic         m0_axis_tvalid,
    input  logic         m0_axis_tready,
    output logic [255:0] m0_axis_tdata,
    output logic [ 31:0] m0_axis_tkeep,
    output logic         m0_axis_tlast,

    output logic         m1_axis_tvalid,
    input  logic         m1_axis_tready,
    output logic [255:0] m1_axis_tdata,
    output logic [ 31:0] m1_axis_tkeep,
    output logic         m1_axis_tlast,

    output logic         m2_axis_tvalid,
    input  logic         m2_axis_tready,
    output logic [255:0] m2_axis_tdata,
    output logic [ 31:0] m2_axis_tkeep,
    output logic         m2_axis_tlast,

    output logic         m3_axis_tvalid,
    input  logic         m3_axis_tready,
    output logic [255:0] m3_axis_tdata,
    output logic [ 31:0] m3_axis_tkeep,
    output logic         m3_axis_tlast,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [13:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    output logic irq
);

  localparam int NUM_PORTS = 4;

  logic  s_axis_tvalid[NUM_PORTS];
  logic  s_axis_tready[NUM_PORTS];
  beat_t s_axis_tdata [NUM_PORTS];
  keep_t s_axis_tkeep [NUM_PORTS];
  logic  s_axis_tlast [NUM_PORTS];
  logic  m_axis_tvalid[NUM_PORTS];
  logic  m_axis_tready[NUM_PORTS];
  beat_t m_axis_tdata [NUM_PORTS];
  keep_t m_axis_tkeep [NUM_PORTS];
  logic  m_axis_tlast [NUM_PORTS];

  // Port flattening
  assign s_axis_tvalid[0] = s0_axis_tvalid;
  assign s_axis_tvalid[1] = s1_axis_tvalid;
  assign s_axis_tvalid[2] = s2_axis_tvalid;
  assign s_axis_tvalid[3] = s3_axis_tvalid;

  assign s_axis_tdata[0] = s0_axis_tdata;
  assign s_axis_tdata[1] = s1_axis_tdata;
  assign s_axis_tdata[2] = s2_axis_tdata;
  assign s_axis_tdata[3] = s3_axis_tdata;

  assign s_axis_tkeep[0] = s0_axis_tkeep;
  assign s_axis_tkeep[1] = s1_axis_tkeep;
  assign s_axis_tkeep[2] = s2_axis_tkeep;
  assign s_axis_tkeep[3] = s3_axis_tkeep;

  assign s_axis_tlast[0] = s0_axis_tlast;
  assign s_axis_tlast[1] = s1_axis_tlast;
  assign s_axis_tlast[2] = s2_axis_tlast;
  assign s_axis_tlast[3] = s3_axis_tlast;

  assign s0_axis_tready = s_axis_tready[0];
  assign s1_axis_tready = s_axis_tready[1];
  assign s2_axis_tready = s_axis_tready[2];
  assign s3_axis_tready = s_axis_tready[3];

  assign m_axis_tready[0] = m0_axis_tready;
  assign m_axis_tready[1] = m1_axis_tready;
  assign m_axis_tready[2] = m2_axis_tready;
  assign m_axis_tready[3] = m3_axis_tready;

  assign m0_axis_tvalid = m_axis_tvalid[0];
  assign m1_axis_tvalid = m_axis_tvalid[1];
  assign m2_axis_tvalid = m_axis_tvalid[2];
  assign m3_axis_tvalid = m_axis_tvalid[3];

  assign m0_axis_tdata = m_axis_tdata[0];
  assign m1_axis_tdata = m_axis_tdata[1];
  assign m2_axis_tdata = m_axis_tdata[2];
  assign m3_axis_tdata = m_axis_tdata[3];

  assign m0_axis_tkeep = m_axis_tkeep[0];
  assign m1_axis_tkeep = m_axis_tkeep[1];
  assign m2_axis_tkeep = m_axis_tkeep[2];
  assign m3_axis_tkeep = m_axis_tkeep[3];

  assign m0_axis_tlast = m_axis_tlast[0];
  assign m1_axis_tlast = m_axis_tlast[1];
  assign m2_axis_tlast = m_axis_tlast[2];
  assign m3_axis_tlast = m_axis_tlast[3];

  cpr_core #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(64),
      .WINDOW     (16),
      .NUM_SLOTS  (256)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

endmodule
