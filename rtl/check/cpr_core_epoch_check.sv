// =============================================================================
// cpr_core_epoch_check.sv : commit arming, epoch and fill bound assertions
// =============================================================================

module cpr_core_epoch_check
  import cpr_pkg::*;
#(
    parameter int NUM_STREAMS = 64,
    parameter int WINDOW      = 16
) (
    input logic clk,
    input logic rst_n,

    input logic  [15:0] tick_prescaler,
    input logic  [ 9:0] timeout,
    input logic  [ 4:0] due_lag,

    input logic   arm,
    input seq_t   arm_request,
    input logic   armed,
    input seq_t   boundary,
    input epoch_t epoch,
    input logic   retire_pulse,
    input logic   rebase_pulse,
    input logic   g_valid,
    input seq_t   g,

    input logic [NUM_STREAMS-1:0] active_attached,
    input logic [NUM_STREAMS-1:0] shadow_attached,
    input seq_t                   next_expected  [NUM_STREAMS],
    input logic [     WINDOW-1:0] held           [NUM_STREAMS],
    input logic [NUM_STREAMS-1:0] expired,
    input logic [NUM_STREAMS-1:0] below_force,
    input logic [NUM_STREAMS-1:0] head_flush
);

  localparam int WINDOW_BITS = (WINDOW > 1) ? $clog2(WINDOW) : 1;
  localparam int FILL_MARGIN = 128;
  localparam int MARGIN_TICK = 64;

  typedef logic [WINDOW_BITS-1:0] window_index_t;

  // ---------------------------------------------------------------------------
  // Arming and epoch
  // ---------------------------------------------------------------------------
  // Earlier values are kept in flops of the checker rather than taken with
  // $past, as in the other checkers.
  logic   arm_before;
  seq_t   expect_boundary;
  seq_t   expect_boundary_before;
  epoch_t epoch_before;

  always_comb begin
    if (!(|active_attached) || !g_valid) begin
      expect_boundary = arm_request;
    end else if (seq_diff(arm_request, g) > 0) begin
      expect_boundary = arm_request;
    end else begin
      expect_boundary = g + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_before   <= 1'b0;
      epoch_before <= '0;
    end else begin
      arm_before   <= arm;
      epoch_before <= epoch;
    end
    expect_boundary_before <= expect_boundary;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      arm_before |-> armed && boundary == expect_boundary_before)
  else
    $error("commit armed at %0d, the arming rules give %0d", $sampled(boundary),
           $sampled(expect_boundary_before));

  assert property (@(posedge clk) disable iff (!rst_n)
      epoch == (retire_pulse ? epoch_before + 1'b1 : epoch_before))
  else
    $error("epoch moved from %0d to %0d outside a swap", $sampled(epoch_before),
           $sampled(epoch));

  // ---------------------------------------------------------------------------
  // Fill bound of a head
  // ---------------------------------------------------------------------------
  // t_due is the cycle in which G reaches NE + L while NE is already the head.
  // The expiry of the head then lies between T x TICK and T x TICK + 128
  // cycles after t_due. A head that became due while an earlier position was
  // the head is not timed, and a re-base or a change of T or TICK ends the
  // timing of a head.
  logic [31:0] cycle;
  logic [31:0] wait_cycles;
  logic        settings_stable;
  logic [15:0] prescaler_before;
  logic [ 9:0] timeout_before;

  assign wait_cycles     = 32'(timeout) * 32'(tick_prescaler);
  assign settings_stable = tick_prescaler == prescaler_before && timeout == timeout_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
    prescaler_before <= tick_prescaler;
    timeout_before   <= timeout;
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    seq_t        head;
    seq_t        head_before;
    logic [ 2:0] settled;
    logic        head_attached;
    logic        head_held;
    logic        due;
    logic        due_before;
    logic        tracking;
    logic [31:0] due_cycle;
    logic [31:0] age;

    assign head          = next_expected[stream];
    assign head_attached = (armed && !seq_before(head, boundary)) ? shadow_attached[stream]
                                                                  : active_attached[stream];
    assign head_held     = held[stream][window_index_t'(head)];
    assign due           = g_valid && head_attached && !seq_before(g, head + seq_t'(due_lag));
    assign age           = cycle - due_cycle;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_before <= '0;
        settled     <= '0;
        due_before  <= 1'b0;
        tracking    <= 1'b0;
        due_cycle   <= '0;
      end else begin
        head_before <= head;
        due_before  <= due;
        if (head != head_before || rebase_pulse) begin
          settled <= '0;
        end else if (settled != 3'd4) begin
          settled <= settled + 1'b1;
        end
        if (head != head_before || rebase_pulse || !settings_stable || !head_attached) begin
          tracking <= 1'b0;
        end else if (due && !due_before && !tracking) begin
          tracking  <= 1'b1;
          due_cycle <= cycle;
        end
      end
    end

    // G_exp never passes G, so a head that is not due cannot have expired
    // once the expiry pipeline has seen it and any re-base
    assert property (@(posedge clk) disable iff (!rst_n)
        settled == 3'd4 && head == head_before && head_attached && !due |-> !expired[stream])
    else $error("head %0d of stream %0d expired before it became due", $sampled(head), stream);

    assert property (@(posedge clk) disable iff (!rst_n)
        tracking && head == head_before && expired[stream] |-> age >= wait_cycles)
    else
      $error("head %0d of stream %0d expired %0d cycles after it became due", $sampled(head),
             stream, $sampled(age));

    assert property (@(posedge clk) disable iff (!rst_n)
        tracking && head == head_before && settings_stable && !head_held
        && tick_prescaler <= 16'(MARGIN_TICK) && age > wait_cycles + FILL_MARGIN
        |-> expired[stream] || below_force[stream] || head_flush[stream])
    else
      $error("head %0d of stream %0d not decided %0d cycles after it became due", $sampled(head),
             stream, $sampled(age));
  end

endmodule
