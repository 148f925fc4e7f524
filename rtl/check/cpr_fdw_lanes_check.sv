// =============================================================================
// cpr_fdw_lanes_check.sv : assertions bound to cpr_fdw_lanes
// =============================================================================

module cpr_fdw_lanes_check
  import cpr_fdw_pkg::*;
#(
    parameter int LANES_LATENCY = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic         data_valid,
    input logic         data_ready,
    input beat_t        data_data,
    input logic         data_header,
    input logic         data_last,
    input epoch_t       data_epoch,
    input logic         weight_valid,
    input logic         weight_ready,
    input logic         out_valid,
    input logic         out_ready,
    input beat_t        out_data,
    input logic         out_header,
    input logic         out_last,
    input epoch_t       out_epoch,
    input logic   [3:0] saturated,
    input logic         idle
);

  localparam int ORDER_DEPTH = 8;
  localparam int ORDER_BITS = $clog2(ORDER_DEPTH);

  logic data_take;
  logic weight_take;
  logic out_take;

  assign data_take   = data_valid && data_ready;
  assign weight_take = weight_valid && weight_ready;
  assign out_take    = out_valid && out_ready;

  // ---------------------------------------------------------------------------
  // Join
  // ---------------------------------------------------------------------------
  a_weight_with_payload :
  assert property (@(posedge clk) disable iff (!rst_n) data_take && !data_header |-> weight_take);

  a_header_without_weight :
  assert property (@(posedge clk) disable iff (!rst_n) data_take && data_header |-> !weight_take);

  a_weight_needs_payload :
  assert property (@(posedge clk) disable iff (!rst_n) weight_take |-> data_take && !data_header);

  // A beat ready to join is never refused while the output moves.
  a_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!out_valid || out_ready) && data_valid && (data_header || weight_valid) |-> data_ready);

  // ---------------------------------------------------------------------------
  // Output stream
  // ---------------------------------------------------------------------------
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_header
  ) && $stable(
      out_last
  ) && (!out_header || $stable(
      out_epoch
  )));

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !out_valid);

  a_saturated_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(saturated) <= LANES);

  a_saturated_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      saturated != '0 |-> out_valid && !out_header);

  // ---------------------------------------------------------------------------
  // Order, framing and header bits
  // ---------------------------------------------------------------------------
  // The flags of every beat taken are queued and compared as it leaves. A
  // header must leave with its bits and epoch unchanged.
  typedef struct packed {
    logic   header;
    logic   last;
    epoch_t epoch;
    beat_t  data;
  } order_t;

  order_t                  order_q     [ORDER_DEPTH];
  logic   [ORDER_BITS-1:0] write_index;
  logic   [ORDER_BITS-1:0] read_index;
  logic   [  ORDER_BITS:0] held;
  order_t                  expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      held        <= '0;
    end else begin
      if (data_take) begin
        order_q[write_index] <= '{
            header: data_header,
            last: data_last,
            epoch: data_epoch,
            data: data_data
        };
        write_index <= write_index + 1'b1;
      end
      if (out_take) begin
        read_index <= read_index + 1'b1;
      end
      held <= held + (ORDER_BITS + 1)'(data_take) - (ORDER_BITS + 1)'(out_take);
    end
  end

  assign expected = order_q[read_index];

  a_beats_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= LANES_LATENCY);

  a_out_taken :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> held != '0);

  a_out_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_header == expected.header && out_last == expected.last);

  a_header_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_header |-> out_data == expected.data && out_epoch == expected.epoch);

  a_idle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> held == '0);

endmodule
