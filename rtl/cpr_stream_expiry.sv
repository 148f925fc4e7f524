// =============================================================================
// cpr_stream_expiry.sv : tick record of G and head expiry
// =============================================================================

module cpr_stream_expiry
  import cpr_pkg::*;
#(
    parameter int NUM_STREAMS = 64
) (
    input logic clk,
    input logic rst_n,

    input logic [15:0] tick_prescaler,
    input logic [ 9:0] timeout,
    input logic [ 4:0] due_lag,

    input logic g_valid,
    input seq_t g,
    input logic rebase_pulse,

    input seq_t next_expected[NUM_STREAMS],

    output logic                   gexp_valid,
    output seq_t                   gexp,
    output seq_t                   gexp_minus_lag,
    output logic [NUM_STREAMS-1:0] expired
);

  typedef logic [RECORD_ADDR_BITS-1:0] record_address_t;

  // ---------------------------------------------------------------------------
  // Tick prescaler
  // ---------------------------------------------------------------------------
  logic [15:0] prescale_count;
  logic        tick;

  assign tick = ({1'b0, prescale_count} + 17'd1) >= {1'b0, tick_prescaler};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prescale_count <= '0;
    end else if (tick) begin
      prescale_count <= '0;
    end else begin
      prescale_count <= prescale_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Record write and read scheduling
  // ---------------------------------------------------------------------------
  // Entries written before a re-base hold another time base. The count of
  // entries written since then keeps such entries from being read, and the
  // ticks of the re-base cycle and the one after it are not counted because
  // G may still carry the old value there.
  logic            rebase_delay;
  logic            rebase_hold;
  record_address_t tick_index;
  record_address_t written_count;
  logic            read_issue;
  record_address_t read_address;
  logic            read_pending;
  logic            read_returned;
  seq_t            read_value;
  logic            read_value_valid;
  logic            entry_ready;

  assign rebase_hold = rebase_pulse || rebase_delay;
  assign entry_ready = (timeout != '0) && ({1'b0, written_count} >= {1'b0, timeout});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rebase_delay  <= 1'b0;
      tick_index    <= '0;
      written_count <= '0;
      read_issue    <= 1'b0;
      read_address  <= '0;
    end else begin
      rebase_delay <= rebase_pulse;
      read_issue   <= 1'b0;
      if (tick) begin
        tick_index   <= tick_index + 1'b1;
        read_issue   <= entry_ready;
        read_address <= tick_index - record_address_t'(timeout);
      end
      if (rebase_hold) begin
        written_count <= '0;
      end else if (tick && (written_count != '1)) begin
        written_count <= written_count + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // G record
  // ---------------------------------------------------------------------------
  // A read that meets the next tick write is dropped. That happens only with
  // a prescaler of 1, where the single-port record cannot serve both.
  logic            record_enable;
  logic            record_write;
  record_address_t record_address;
  seq_t            record_data;

  assign record_enable  = tick || read_issue;
  assign record_write   = tick;
  assign record_address = tick ? tick_index : read_address;

  cpr_ram_sp #(
      .WIDTH(SEQ_BITS),
      .DEPTH(RECORD_DEPTH)
  ) u_record (
      .clk       (clk),
      .enable    (record_enable),
      .write     (record_write),
      .address   (record_address),
      .write_data(g),
      .read_data (record_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending     <= 1'b0;
      read_returned    <= 1'b0;
      read_value_valid <= 1'b0;
    end else begin
      read_pending     <= read_issue && !tick && !rebase_hold;
      read_returned    <= read_pending && !rebase_hold;
      read_value_valid <= read_returned && !rebase_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (read_returned) begin
      read_value <= record_data;
    end
  end

  // ---------------------------------------------------------------------------
  // G_exp
  // ---------------------------------------------------------------------------
  logic gexp_loaded;
  logic gexp_valid_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gexp_loaded <= 1'b0;
      gexp        <= '0;
    end else if (rebase_pulse) begin
      gexp_loaded <= 1'b0;
    end else if (rebase_delay) begin
      gexp_loaded <= 1'b1;
      gexp        <= g;
    end else if (read_value_valid && seq_before(gexp, read_value)) begin
      gexp <= read_value;
    end
  end

  assign gexp_valid_next = gexp_loaded && g_valid && !rebase_pulse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gexp_valid     <= 1'b0;
      gexp_minus_lag <= '0;
    end else begin
      gexp_valid     <= gexp_valid_next;
      gexp_minus_lag <= gexp - seq_t'(due_lag);
    end
  end

  // ---------------------------------------------------------------------------
  // Head expiry, all streams in parallel
  // ---------------------------------------------------------------------------
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_expiry
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expired[stream] <= 1'b0;
      end else begin
        expired[stream] <= gexp_valid && !rebase_pulse &&
            !seq_before(gexp_minus_lag, next_expected[stream]);
      end
    end
  end

endmodule
