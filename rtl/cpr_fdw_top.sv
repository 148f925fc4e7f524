// =============================================================================
// cpr_fdw_top.sv : weighting engine, flat ports
// =============================================================================

module cpr_fdw_top
  import cpr_fdw_pkg::*;
#(
    parameter int MAP_DEPTH     = MAP_ENTRIES,
    parameter int MODEL_DEPTH   = ANTENNAS,
    parameter int PAYLOAD_SHIFT = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [255:0] s_axis_tdata,
    input  logic [ 31:0] s_axis_tkeep,
    input  logic         s_axis_tlast,

    output logic         m_axis_tvalid,
    input  logic         m_axis_tready,
    output logic [255:0] m_axis_tdata,
    output logic [ 31:0] m_axis_tkeep,
    output logic         m_axis_tlast,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Unit connections
  // ---------------------------------------------------------------------------
  config_t     cfg;
  input_stop_t input_stop_limit;

  cpr_fdw_lookup_if lookup_bus ();
  cpr_fdw_beat_if beat_bus ();
  cpr_fdw_model_if model_bus ();
  cpr_fdw_phase_if phase_bus ();
  cpr_fdw_weight_if weight_bus ();
  cpr_fdw_stream_if data_bus ();
  cpr_fdw_stream_if weighted_bus ();
  cpr_fdw_table_if table_bus ();

  logic       packet_in;
  logic       packet_out;
  logic       malformed;
  logic       seq_error;
  logic       unmapped;
  logic       stale;
  logic       range_error;
  logic [3:0] saturated;
  logic       input_stop;

  logic       ingress_idle;
  logic       lanes_idle;
  logic       egress_idle;
  logic       engine_idle;

  assign engine_idle = ingress_idle && lanes_idle && egress_idle;

  // ---------------------------------------------------------------------------
  // Input and tables
  // ---------------------------------------------------------------------------
  cpr_fdw_ingress #(
      .PAYLOAD_SHIFT(PAYLOAD_SHIFT)
  ) u_ingress (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .input_stop_limit(input_stop_limit),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tkeep    (s_axis_tkeep),
      .s_axis_tlast    (s_axis_tlast),
      .lookup          (lookup_bus),
      .beat            (beat_bus),
      .data            (data_bus),
      .packet_in       (packet_in),
      .malformed       (malformed),
      .seq_error       (seq_error),
      .unmapped        (unmapped),
      .stale           (stale),
      .input_stop      (input_stop),
      .idle            (ingress_idle)
  );

  cpr_fdw_tables #(
      .MAP_DEPTH  (MAP_DEPTH),
      .MODEL_DEPTH(MODEL_DEPTH)
  ) u_tables (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .lookup   (lookup_bus),
      .model    (model_bus),
      .table_bus(table_bus)
  );

  // ---------------------------------------------------------------------------
  // Weight path
  // ---------------------------------------------------------------------------
  cpr_fdw_phase u_phase (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .beat       (beat_bus),
      .model      (model_bus),
      .phase      (phase_bus),
      .range_error(range_error)
  );

  cpr_fdw_rotor u_rotor (
      .clk   (clk),
      .rst_n (rst_n),
      .phase (phase_bus),
      .weight(weight_bus)
  );

  cpr_fdw_lanes u_lanes (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .data     (data_bus),
      .weight   (weight_bus),
      .out      (weighted_bus),
      .saturated(saturated),
      .idle     (lanes_idle)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  cpr_fdw_egress u_egress (
      .clk          (clk),
      .rst_n        (rst_n),
      .in           (weighted_bus),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .packet_out   (packet_out),
      .idle         (egress_idle)
  );

  // ---------------------------------------------------------------------------
  // Registers, counters and interrupt
  // ---------------------------------------------------------------------------
  cpr_fdw_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .irq             (irq),
      .cfg             (cfg),
      .input_stop_limit(input_stop_limit),
      .table_bus       (table_bus),
      .packet_in       (packet_in),
      .packet_out      (packet_out),
      .malformed       (malformed),
      .seq_error       (seq_error),
      .unmapped        (unmapped),
      .stale           (stale),
      .range_error     (range_error),
      .saturated       (saturated),
      .input_stop      (input_stop),
      .engine_idle     (engine_idle)
  );

endmodule
