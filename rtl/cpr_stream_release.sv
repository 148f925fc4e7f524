// =============================================================================
// cpr_stream_release.sv : releasable heads per output and retire check
// =============================================================================

module cpr_stream_release
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS   = 4,
    parameter int NUM_STREAMS = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                    armed,
    input seq_t                    boundary,
    input logic  [NUM_STREAMS-1:0] active_attached,
    input logic  [NUM_STREAMS-1:0] shadow_attached,
    input port_t                   active_port    [NUM_STREAMS],
    input port_t                   shadow_port    [NUM_STREAMS],

    input seq_t                   next_expected[NUM_STREAMS],
    input logic [NUM_STREAMS-1:0] head_held,
    input logic [NUM_STREAMS-1:0] head_refused,
    input logic [NUM_STREAMS-1:0] below_force,
    input logic [NUM_STREAMS-1:0] head_flush,
    input logic [NUM_STREAMS-1:0] expired,
    input logic [NUM_STREAMS-1:0] blocked,

    output logic [NUM_STREAMS-1:0] past_boundary,
    output logic [NUM_STREAMS-1:0] releasable   [NUM_PORTS],
    output logic                   retire_ready
);

  // ---------------------------------------------------------------------------
  // Head against the boundary, all streams in parallel
  // ---------------------------------------------------------------------------
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_boundary
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        past_boundary[stream] <= 1'b0;
      end else begin
        past_boundary[stream] <= armed && !seq_before(next_expected[stream], boundary);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Releasable vectors
  // ---------------------------------------------------------------------------
  // A stream touched by a release or an arm is held back for two cycles, until
  // the registered expiry and boundary bits have seen its new head.
  logic  [NUM_STREAMS-1:0] head_ready;
  logic  [NUM_STREAMS-1:0] head_attached;
  port_t                   head_port     [NUM_STREAMS];

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_head
    logic use_shadow;

    assign use_shadow = armed && past_boundary[stream];
    assign head_attached[stream] = use_shadow ? shadow_attached[stream] : active_attached[stream];
    assign head_port[stream] = use_shadow ? shadow_port[stream] : active_port[stream];
    assign head_ready[stream]    = head_attached[stream] && !blocked[stream]
                                && (head_held[stream] || head_refused[stream] || expired[stream]
                                 || below_force[stream] || head_flush[stream]);
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          releasable[port][stream] <= 1'b0;
        end else begin
          releasable[port][stream] <= head_ready[stream] && (head_port[stream] == port_t'(port));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retire check
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_ready <= 1'b0;
    end else begin
      retire_ready <= armed && &(past_boundary | ~active_attached);
    end
  end

endmodule
