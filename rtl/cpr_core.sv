// =============================================================================
// cpr_core.sv : Campobasso-PR router core, sized by parameters
// =============================================================================

module cpr_core
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS     = 4,
    parameter int NUM_STREAMS   = 64,
    parameter int WINDOW        = 16,
    parameter int NUM_SLOTS     = 256,
    // Payloads shortened by a power of two, for the small formal build only
    parameter int PAYLOAD_SHIFT = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic  s_axis_tvalid[NUM_PORTS],
    output logic  s_axis_tready[NUM_PORTS],
    input  beat_t s_axis_tdata [NUM_PORTS],
    input  keep_t s_axis_tkeep [NUM_PORTS],
    input  logic  s_axis_tlast [NUM_PORTS],

    output logic  m_axis_tvalid[NUM_PORTS],
    input  logic  m_axis_tready[NUM_PORTS],
    output beat_t m_axis_tdata [NUM_PORTS],
    output keep_t m_axis_tkeep [NUM_PORTS],
    output logic  m_axis_tlast [NUM_PORTS],

    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [APB_ADDR_BITS-1:0] paddr,
    input  logic [             31:0] pwdata,
    input  logic [              3:0] pstrb,
    input  logic [              2:0] pprot,
    output logic                     pready,
    output logic [             31:0] prdata,
    output logic                     pslverr,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Unit links
  // ---------------------------------------------------------------------------
  config_t         cfg;
  ingress_events_t ingress_events[NUM_PORTS];
  egress_events_t  egress_events [NUM_PORTS];
  stream_events_t  stream_events;
  remap_events_t   remap_events;

  cpr_lookup_if lookup_bus[NUM_PORTS] ();
  cpr_slot_if slot_bus[NUM_PORTS] ();
  cpr_write_if write_bus[NUM_PORTS] ();
  cpr_commit_if commit_bus[NUM_PORTS] ();
  cpr_release_if #(.NUM_STREAMS(NUM_STREAMS)) release_bus[NUM_PORTS] ();
  cpr_read_if read_bus[NUM_PORTS] ();
  cpr_early_if early_bus ();
  cpr_route_if #(.NUM_STREAMS(NUM_STREAMS)) route_bus ();
  cpr_table_if table_bus ();
  cpr_flush_if flush_bus ();

  // ---------------------------------------------------------------------------
  // Inputs and outputs
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    cpr_ingress #(
        .PORT_INDEX   (port),
        .NUM_PORTS    (NUM_PORTS),
        .NUM_STREAMS  (NUM_STREAMS),
        .PAYLOAD_SHIFT(PAYLOAD_SHIFT)
    ) u_ingress (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg          (cfg),
        .s_axis_tvalid(s_axis_tvalid[port]),
        .s_axis_tready(s_axis_tready[port]),
        .s_axis_tdata (s_axis_tdata[port]),
        .s_axis_tkeep (s_axis_tkeep[port]),
        .s_axis_tlast (s_axis_tlast[port]),
        .lookup       (lookup_bus[port]),
        .slot         (slot_bus[port]),
        .write        (write_bus[port]),
        .commit       (commit_bus[port]),
        .events       (ingress_events[port])
    );

    cpr_egress #(
        .PORT_INDEX   (port),
        .NUM_STREAMS  (NUM_STREAMS),
        .PAYLOAD_SHIFT(PAYLOAD_SHIFT)
    ) u_egress (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg          (cfg),
        .m_axis_tvalid(m_axis_tvalid[port]),
        .m_axis_tready(m_axis_tready[port]),
        .m_axis_tdata (m_axis_tdata[port]),
        .m_axis_tkeep (m_axis_tkeep[port]),
        .m_axis_tlast (m_axis_tlast[port]),
        .release_bus  (release_bus[port]),
        .read         (read_bus[port]),
        .events       (egress_events[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Shared units
  // ---------------------------------------------------------------------------
  cpr_remap #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_remap (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .lookup   (lookup_bus),
      .early    (early_bus),
      .route    (route_bus),
      .table_bus(table_bus),
      .events   (remap_events)
  );

  cpr_stream #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS),
      .WINDOW     (WINDOW)
  ) u_stream (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .route      (route_bus),
      .early      (early_bus),
      .commit     (commit_bus),
      .release_bus(release_bus),
      .flush      (flush_bus),
      .events     (stream_events)
  );

  cpr_buffer #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_SLOTS  (NUM_SLOTS)
  ) u_buffer (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .slot (slot_bus),
      .write(write_bus),
      .read (read_bus)
  );

  cpr_ctrl #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .cfg           (cfg),
      .table_bus     (table_bus),
      .flush         (flush_bus),
      .ingress_events(ingress_events),
      .stream_events (stream_events),
      .egress_events (egress_events),
      .remap_events  (remap_events),
      .irq           (irq)
  );

endmodule
