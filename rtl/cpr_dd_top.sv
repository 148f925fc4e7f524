// =============================================================================
// cpr_dd_top.sv : dedispersion engine, flat ports
// =============================================================================

module cpr_dd_top
  import cpr_dd_pkg::*;
#(
    parameter int CHANNELS  = CHANNELS_FULL,
    parameter int BANKS     = BANKS_FULL,
    parameter int TRIALS    = TRIALS_FULL,
    parameter int RING_BINS = RING_BINS_FULL,
    parameter int WIDTHS    = WIDTHS_FULL,
    parameter int KLIM_MAX  = KLIM_MAX_FULL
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
    output logic [127:0] m_axis_tdata,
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
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int GROUPS = CHANNELS / BANKS;
  localparam int GROUP_INDEX_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int ADDRESS_BITS = $clog2(RING_BINS * GROUPS);
  localparam int TRIAL_BITS = $clog2(TRIALS);
  localparam int SUM_BITS = VALUE_BITS + $clog2(CHANNELS);

  // ---------------------------------------------------------------------------
  // Unit connections
  // ---------------------------------------------------------------------------
  config_t                   cfg;
  logic                      restart;

  events_t                   ingress_events;
  events_t                   tables_events;
  events_t                   bins_events;
  events_t                   sweep_events;
  events_t                   search_events;
  events_t                   report_events;
  events_t                   events;
  logic                      disabled_verdict;

  logic                      ingress_ready;
  logic                      report_valid;
  logic    [RECORD_BITS-1:0] report_data;
  logic                      report_last;
  logic                      ctrl_ready;
  logic    [           31:0] ctrl_data;
  logic                      ctrl_error;
  logic                      ctrl_irq;

  cpr_dd_lookup_if lookup_bus ();
  cpr_dd_packet_if packet_bus ();
  cpr_dd_commit_if commit_bus ();
  cpr_dd_gain_if gain_bus ();
  cpr_dd_slope_if #(
      .BANKS     (BANKS),
      .GROUP_BITS(GROUP_INDEX_BITS)
  ) slope_bus ();
  cpr_dd_store_if #(
      .BANKS       (BANKS),
      .ADDRESS_BITS(ADDRESS_BITS)
  ) store_bus ();
  cpr_dd_window_if window_bus ();
  cpr_dd_result_if #(
      .TRIALS    (TRIALS),
      .TRIAL_BITS(TRIAL_BITS),
      .SUM_BITS  (SUM_BITS)
  ) result_bus ();
  cpr_dd_record_if record_bus ();
  cpr_dd_table_if table_bus ();
  cpr_dd_mean_if mean_bus ();

  // Every unit drives only its own event fields, so the bundles merge by OR
  assign events = ingress_events | tables_events | bins_events | sweep_events | search_events
                | report_events;

  // ---------------------------------------------------------------------------
  // Input and tables
  // ---------------------------------------------------------------------------
  cpr_dd_ingress #(
      .CHANNELS(CHANNELS)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(ingress_ready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .cfg          (cfg),
      .restart      (restart),
      .lookup       (lookup_bus),
      .packets      (packet_bus),
      .events       (ingress_events)
  );

  cpr_dd_tables #(
      .CHANNELS(CHANNELS),
      .BANKS   (BANKS)
  ) u_tables (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .lookup(lookup_bus),
      .gains (gain_bus),
      .slopes(slope_bus),
      .commit(commit_bus),
      .access(table_bus),
      .events(tables_events)
  );

  // ---------------------------------------------------------------------------
  // Bins and store
  // ---------------------------------------------------------------------------
  cpr_dd_bins #(
      .CHANNELS (CHANNELS),
      .BANKS    (BANKS),
      .RING_BINS(RING_BINS)
  ) u_bins (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .restart         (restart),
      .packets         (packet_bus),
      .gains           (gain_bus),
      .commit          (commit_bus),
      .store           (store_bus),
      .window          (window_bus),
      .means           (mean_bus),
      .events          (bins_events),
      .disabled_verdict(disabled_verdict)
  );

  cpr_dd_store #(
      .CHANNELS (CHANNELS),
      .BANKS    (BANKS),
      .RING_BINS(RING_BINS)
  ) u_store (
      .clk  (clk),
      .store(store_bus)
  );

  // ---------------------------------------------------------------------------
  // Sweep, search and records
  // ---------------------------------------------------------------------------
  cpr_dd_sweep #(
      .CHANNELS (CHANNELS),
      .BANKS    (BANKS),
      .TRIALS   (TRIALS),
      .RING_BINS(RING_BINS)
  ) u_sweep (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .restart(restart),
      .window (window_bus),
      .commit (commit_bus),
      .slopes (slope_bus),
      .store  (store_bus),
      .results(result_bus),
      .events (sweep_events)
  );

  cpr_dd_search #(
      .CHANNELS(CHANNELS),
      .TRIALS  (TRIALS),
      .WIDTHS  (WIDTHS)
  ) u_search (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .results(result_bus),
      .records(record_bus),
      .events (search_events)
  );

  cpr_dd_report u_report (
      .clk          (clk),
      .rst_n        (rst_n),
      .records      (record_bus),
      .m_axis_tvalid(report_valid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (report_data),
      .m_axis_tlast (report_last),
      .events       (report_events)
  );

  // ---------------------------------------------------------------------------
  // Registers, counters and interrupt
  // ---------------------------------------------------------------------------
  cpr_dd_ctrl #(
      .CHANNELS(CHANNELS),
      .KLIM_MAX(KLIM_MAX)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (ctrl_ready),
      .prdata          (ctrl_data),
      .pslverr         (ctrl_error),
      .cfg             (cfg),
      .restart         (restart),
      .tables          (table_bus),
      .means           (mean_bus),
      .progress        (commit_bus),
      .events          (events),
      .disabled_verdict(disabled_verdict),
      .irq             (ctrl_irq)
  );

  // ---------------------------------------------------------------------------
  // Outputs, quiet while in reset
  // ---------------------------------------------------------------------------
  assign s_axis_tready = rst_n && ingress_ready;
  assign m_axis_tvalid = rst_n && report_valid;
  assign m_axis_tdata  = report_data;
  assign m_axis_tlast  = report_last;
  assign pready        = rst_n && ctrl_ready;
  assign prdata        = rst_n ? ctrl_data : '0;
  assign pslverr       = rst_n && ctrl_error;
  assign irq           = rst_n && ctrl_irq;

endmodule
