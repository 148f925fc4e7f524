// =============================================================================
// cpr_fdw_top_check.sv : epoch, stream and progress assertions of the engine
// =============================================================================

module cpr_fdw_top_check
  import cpr_fdw_pkg::*;
#(
    parameter int HEADER_BOUND = 32,
    parameter int SWAP_BOUND   = 2
) (
    input logic clk,
    input logic rst_n,

    input logic  in_valid,
    input logic  in_ready,
    input logic  in_last,
    input logic  out_taken,
    input beat_t out_data,
    input logic  out_last,
    input logic  out_ready,
    input logic  engine_idle,

    input logic           lookup_valid,
    input seq_t           lookup_seq,
    input logic           lookup_counted,
    input logic           answer_valid,
    input lookup_result_e answer_result,
    input logic           answer_copy,
    input epoch_t         answer_epoch,
    input logic           model_read,
    input logic           model_copy,
    input logic           beat_valid,
    input logic           beat_last,

    input logic armed,
    input logic retiring,
    input logic active,
    input epoch_t epoch,
    input seq_t boundary,
    input logic swap,
    input logic command_accepted,
    input logic seq_error_now,
    input logic [LAG_BITS-1:0] lag,

    input logic header_failed,
    input logic seq_error,
    input logic unmapped,
    input logic stale,

    input size_code_e  size,
    input input_stop_t input_stop_limit,
    input logic        input_stop
);

  localparam int COUNT_BITS = 32;

  typedef logic [COUNT_BITS-1:0] count_t;

  logic in_taken;

  assign in_taken = in_valid && in_ready;

  // ---------------------------------------------------------------------------
  // Copy and epoch of each lookup
  // ---------------------------------------------------------------------------
  logic   pending;
  logic   lookup_shadow;
  logic   lookup_copy;
  epoch_t lookup_epoch;

  assign pending       = armed || retiring;
  assign lookup_shadow = pending && (seq_diff(lookup_seq, boundary) >= 0);
  assign lookup_copy   = active ^ lookup_shadow;
  assign lookup_epoch  = epoch + epoch_t'(lookup_shadow);

  function automatic logic holds_epoch(input logic copy, input epoch_t wanted);
    return ((copy == active) && (wanted == epoch))
        || ((copy != active) && pending && (wanted == epoch + 1'b1));
  endfunction

  // ---------------------------------------------------------------------------
  // Output framing position
  // ---------------------------------------------------------------------------
  logic   out_header_q;
  epoch_t out_epoch;
  seq_t   out_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_header_q <= 1'b1;
    end else if (out_taken) begin
      out_header_q <= out_last;
    end
  end

  assign out_epoch = {
    beat_byte(out_data, HDR_WEIGHT_EPOCH_BYTE), beat_byte(out_data, HDR_WEIGHT_EPOCH_BYTE + 1)
  };
  assign out_seq = {
    header_word(out_data, HDR_SEQ_BYTE / 2), header_word(out_data, HDR_SEQ_BYTE / 2 + 1)
  };

  // ---------------------------------------------------------------------------
  // Accepted packets in header order
  // ---------------------------------------------------------------------------
  // Descriptors of a packet are issued before the answer of the next header,
  // so the last accepted answer names the packet whose model reads run. A
  // packet is open from its accepted answer and in flight from its lookup,
  // both until its last descriptor. The flight count drops one cycle after
  // the tables see an unmapped entry, so it serves the swap bound only.
  logic   accepted;
  logic   reading_copy_q;
  epoch_t reading_epoch_q;
  epoch_t out_epochs      [$];
  seq_t   out_seqs        [$];
  seq_t   lookup_seqs     [$];
  int     open_packets_q  [2];
  int     flight_q        [2];

  assign accepted = answer_valid && (answer_result == LOOKUP_ACCEPTED);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_seqs.delete();
      out_epochs.delete();
      out_seqs.delete();
      open_packets_q  <= '{0, 0};
      flight_q        <= '{0, 0};
      reading_copy_q  <= 1'b0;
      reading_epoch_q <= '0;
    end else begin
      if (lookup_valid) begin
        lookup_seqs.push_back(lookup_seq);
      end
      if (answer_valid && lookup_seqs.size() != 0) begin
        if (accepted) begin
          out_epochs.push_back(answer_epoch);
          out_seqs.push_back(lookup_seqs[0]);
        end
        void'(lookup_seqs.pop_front());
      end
      if (accepted) begin
        reading_copy_q  <= answer_copy;
        reading_epoch_q <= answer_epoch;
      end
      for (int copy = 0; copy < 2; copy++) begin
        open_packets_q[copy] <= open_packets_q[copy]
                              + int'(accepted && (answer_copy == 1'(copy)))
                              - int'(beat_valid && beat_last && (reading_copy_q == 1'(copy)));
        flight_q[copy] <= flight_q[copy]
                        + int'(lookup_counted && (lookup_copy == 1'(copy)))
                        - int'(answer_valid && (answer_result == LOOKUP_UNMAPPED)
                               && (answer_copy == 1'(copy)))
                        - int'(beat_valid && beat_last && (reading_copy_q == 1'(copy)));
      end
      if (out_taken && out_header_q && out_epochs.size() != 0) begin
        void'(out_epochs.pop_front());
        void'(out_seqs.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Epoch atomicity
  // ---------------------------------------------------------------------------
  a_answer_copy_and_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> ##LOOKUP_LATENCY (answer_result != LOOKUP_ACCEPTED)
      || ((answer_copy == $past(
      lookup_copy, LOOKUP_LATENCY
  )) && (answer_epoch == $past(
      lookup_epoch, LOOKUP_LATENCY
  ))));

  a_model_read_from_epoch_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_read |-> (model_copy == reading_copy_q) && holds_epoch(
      model_copy, reading_epoch_q
  ));

  a_output_header_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_taken && out_header_q && (out_epochs.size() != 0) |-> out_epoch == out_epochs[0]);

  // ---------------------------------------------------------------------------
  // Swap
  // ---------------------------------------------------------------------------
  a_swap_no_old_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap |-> (open_packets_q[active] == 0) && !(lookup_counted && (lookup_copy == active)));

  a_epoch_moves_with_active :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      active
  ) |-> (epoch == $past(
      epoch
  ) + 1'b1) && $past(
      swap
  ));

  // ---------------------------------------------------------------------------
  // Conservation and order
  // ---------------------------------------------------------------------------
  count_t headers_in_q;
  count_t packets_out_q;
  count_t drops_q;
  logic   in_header_q;
  count_t drops_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_header_q   <= 1'b1;
      headers_in_q  <= '0;
      packets_out_q <= '0;
      drops_q       <= '0;
    end else begin
      if (in_taken) begin
        in_header_q <= in_last;
      end
      headers_in_q  <= headers_in_q + count_t'(in_taken && in_header_q);
      packets_out_q <= packets_out_q + count_t'(out_taken && out_last);
      drops_q       <= drops_q + drops_now;
    end
  end

  assign drops_now = count_t'(header_failed) + count_t'(seq_error) + count_t'(unmapped)
                   + count_t'(stale);

  a_output_in_header_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_taken && out_header_q |-> (out_seqs.size() != 0) && (out_seq == out_seqs[0]));

  a_packets_balance_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_idle && in_header_q |-> headers_in_q == packets_out_q + drops_q + drops_now);

  a_packets_never_exceed :
  assert property (@(posedge clk) disable iff (!rst_n) packets_out_q + drops_q <= headers_in_q);

  // ---------------------------------------------------------------------------
  // Input stop limit
  // ---------------------------------------------------------------------------
  // An open packet's wait count restarts at every beat taken and counts only
  // cycles with tvalid low and tready high. The packet is stopped at the end
  // of the waiting cycle in which the count reaches the limit.
  count_t payload_beats;
  logic   open_q;
  count_t beat_q;
  count_t wait_q;
  logic   waiting;
  logic   stop_due;

  assign payload_beats = count_t'(1) << payload_log2(size);
  assign waiting = open_q && in_ready && !in_valid;
  assign stop_due      = waiting && (input_stop_limit != '0)
                      && (wait_q + 1 >= count_t'(input_stop_limit));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      beat_q <= '0;
      wait_q <= '0;
    end else if (in_taken) begin
      wait_q <= '0;
      if (in_header_q) begin
        open_q <= !in_last;
        beat_q <= '0;
      end else if (open_q) begin
        open_q <= !in_last && (beat_q + 1 != payload_beats);
        beat_q <= beat_q + 1;
      end
    end else if (stop_due) begin
      open_q <= 1'b0;
      wait_q <= '0;
    end else if (waiting) begin
      wait_q <= wait_q + 1;
    end
  end

  a_input_stop_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 input_stop == $past(stop_due));

  // ---------------------------------------------------------------------------
  // Progress with the output ready
  // ---------------------------------------------------------------------------
  // A header leaves only with its first payload beat, so the header bound
  // counts from the header in, less the cycles in which the input held that
  // beat back. A stopped packet's first pad beat enters in the cycle of the
  // input stop event. A header with tlast is padded from the next cycle.
  logic   watch_q;
  logic   first_in_q;
  count_t header_age_q;
  logic   first_in;
  logic   header_out;

  assign header_out = out_taken && out_header_q;
  assign first_in   = first_in_q || (in_taken && !in_header_q) || input_stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q      <= 1'b0;
      first_in_q   <= 1'b0;
      header_age_q <= '0;
    end else if (in_taken && in_header_q && engine_idle) begin
      watch_q      <= 1'b1;
      first_in_q   <= in_last;
      header_age_q <= '0;
    end else if (watch_q) begin
      if (header_out || (drops_now != '0) || !out_ready) begin
        watch_q <= 1'b0;
      end
      first_in_q   <= first_in;
      header_age_q <= header_age_q + count_t'(first_in);
    end
  end

  a_header_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_q && !header_out && (drops_now == '0) && out_ready
      |-> header_age_q + count_t'(first_in) < count_t'(HEADER_BOUND));

  a_retire_at_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && lookup_valid && !seq_error_now && !command_accepted
      && (seq_diff(
      lookup_seq, boundary
  ) >= signed'(SEQ_BITS'(lag))) |=> retiring);

  a_swap_after_last_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      not ((retiring && (flight_q[active] == 0)) [* SWAP_BOUND + 1]));

endmodule
