// =============================================================================
// cpr_buffer_freelist.sv : slot pool, grants, caps and owner records
// =============================================================================

module cpr_buffer_freelist
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS   = 4,
    parameter int NUM_STREAMS = 64,
    parameter int NUM_SLOTS   = 256
) (
    input logic               clk,
    input logic               rst_n,
    input logic [SLOT_BITS:0] stream_cap,
    input logic [SLOT_BITS:0] output_cap,

    input  logic        req_valid [NUM_PORTS],
    input  stream_t     req_stream[NUM_PORTS],
    input  port_t       req_port  [NUM_PORTS],
    input  user_flags_t req_flags [NUM_PORTS],
    output logic        grant     [NUM_PORTS],
    output slot_t       grant_slot[NUM_PORTS],
    output logic        refuse    [NUM_PORTS],

    input logic                         done_valid  [NUM_PORTS],
    input logic                         done_release[NUM_PORTS],
    input logic [$clog2(NUM_SLOTS)-1:0] done_slot   [NUM_PORTS],

    input  logic  free_valid[NUM_PORTS],
    output logic  free_ready[NUM_PORTS],
    input  slot_t free_slot [NUM_PORTS],

    input  slot_t       flags_slot[NUM_PORTS],
    output user_flags_t flags     [NUM_PORTS]
);

  localparam int SLOT_INDEX_BITS = $clog2(NUM_SLOTS);
  localparam int STREAM_INDEX_BITS = $clog2(NUM_STREAMS);
  localparam int PORT_INDEX_BITS = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int COUNT_BITS = SLOT_BITS + 1;

  typedef logic [SLOT_INDEX_BITS-1:0] slot_index_t;
  typedef logic [STREAM_INDEX_BITS-1:0] stream_index_t;
  typedef logic [PORT_INDEX_BITS-1:0] port_index_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  // A slot is in the pool, the grant candidate, allocated, or in the return
  // stage. An allocated slot carries writing until its staged writes are
  // done, and freed once its owner gives it back.
  logic          [NUM_SLOTS-1:0] pool;
  logic          [NUM_SLOTS-1:0] writing;
  logic          [NUM_SLOTS-1:0] freed;
  logic                          candidate_valid;
  slot_index_t                   candidate;
  logic                          return_valid;
  slot_index_t                   return_slot;

  stream_index_t                 owner_stream    [  NUM_SLOTS];
  port_index_t                   owner_port      [  NUM_SLOTS];
  user_flags_t                   owner_flags     [  NUM_SLOTS];

  count_t                        stream_count    [NUM_STREAMS];
  count_t                        output_count    [  NUM_PORTS];

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  logic          [NUM_PORTS-1:0] below_caps;
  logic          [NUM_PORTS-1:0] eligible;
  logic                          grant_any;
  port_index_t                   winner;
  port_index_t                   next_port;
  stream_index_t                 grant_stream;
  port_index_t                   grant_output;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      below_caps[port] = (stream_count[stream_index_t'(req_stream[port])] < stream_cap) &&
                         (output_count[port_index_t'(req_port[port])] < output_cap);
      eligible[port]   = req_valid[port] && below_caps[port];
    end
  end

  // Round robin, starting at next_port
  always_comb begin
    winner = next_port;
    for (int offset = NUM_PORTS - 1; offset >= 0; offset--) begin
      if (eligible[(32'(next_port)+offset)%NUM_PORTS]) begin
        winner = port_index_t'((32'(next_port) + offset) % NUM_PORTS);
      end
    end
  end

  assign grant_any    = rst_n && candidate_valid && (|eligible);
  assign grant_stream = stream_index_t'(req_stream[winner]);
  assign grant_output = port_index_t'(req_port[winner]);

  // A request at its stream or output cap is refused at once. Waiting for
  // the cap would hold the input, and every packet behind it, for the whole
  // admission bound, so only a request short of a free slot waits.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_grant
    assign grant[port]      = grant_any && (winner == port_index_t'(port));
    assign grant_slot[port] = SLOT_BITS'(candidate);
    assign refuse[port]     = rst_n && req_valid[port] && !below_caps[port];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_port <= '0;
    end else if (grant_any) begin
      next_port <= (32'(winner) == NUM_PORTS - 1) ? '0 : winner + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any) begin
      owner_stream[candidate] <= grant_stream;
      owner_port[candidate]   <= grant_output;
      owner_flags[candidate]  <= req_flags[winner];
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate from the pool
  // ---------------------------------------------------------------------------
  logic        pool_found;
  slot_index_t pool_first;
  logic        candidate_load;

  cpr_buffer_pick #(
      .WIDTH(NUM_SLOTS)
  ) u_pool_pick (
      .request(pool),
      .found  (pool_found),
      .index  (pool_first)
  );

  assign candidate_load = (!candidate_valid || grant_any) && pool_found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid <= 1'b0;
    end else if (candidate_load) begin
      candidate_valid <= 1'b1;
    end else if (grant_any) begin
      candidate_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (candidate_load) begin
      candidate <= pool_first;
    end
  end

  // ---------------------------------------------------------------------------
  // Frees and returns
  // ---------------------------------------------------------------------------
  logic        [NUM_SLOTS-1:0] writes_done;
  logic        [NUM_SLOTS-1:0] free_set;
  logic        [NUM_SLOTS-1:0] returnable;
  logic                        return_found;
  slot_index_t                 return_first;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_free_ready
    assign free_ready[port] = rst_n;
  end

  always_comb begin
    writes_done = '0;
    free_set    = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (done_valid[port]) begin
        writes_done[done_slot[port]] = 1'b1;
      end

      if (done_valid[port] && done_release[port]) begin
        free_set[done_slot[port]] = 1'b1;
      end

      if (free_valid[port] && free_ready[port]) begin
        free_set[slot_index_t'(free_slot[port])] = 1'b1;
      end
    end
  end

  // A slot goes back only when it is freed and no write of it is staged
  assign returnable = freed & ~writing;

  cpr_buffer_pick #(
      .WIDTH(NUM_SLOTS)
  ) u_return_pick (
      .request(returnable),
      .found  (return_found),
      .index  (return_first)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool         <= '1;
      writing      <= '0;
      freed        <= '0;
      return_valid <= 1'b0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (candidate_load && pool_first == slot_index_t'(slot)) begin
          pool[slot] <= 1'b0;
        end else if (return_valid && return_slot == slot_index_t'(slot)) begin
          pool[slot] <= 1'b1;
        end

        if (grant_any && candidate == slot_index_t'(slot)) begin
          writing[slot] <= 1'b1;
        end else if (writes_done[slot]) begin
          writing[slot] <= 1'b0;
        end

        if (free_set[slot]) begin
          freed[slot] <= 1'b1;
        end else if (return_found && return_first == slot_index_t'(slot)) begin
          freed[slot] <= 1'b0;
        end
      end

      return_valid <= return_found;
    end
  end

  always_ff @(posedge clk) begin
    if (return_found) begin
      return_slot <= return_first;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream and output counts
  // ---------------------------------------------------------------------------
  stream_index_t return_stream;
  port_index_t   return_output;

  assign return_stream = owner_stream[return_slot];
  assign return_output = owner_port[return_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        stream_count[stream] <= '0;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        output_count[port] <= '0;
      end
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        stream_count[stream] <= stream_count[stream]
            + count_t'(grant_any && grant_stream == stream_index_t'(stream))
            - count_t'(return_valid && return_stream == stream_index_t'(stream));
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        output_count[port] <= output_count[port]
            + count_t'(grant_any && grant_output == port_index_t'(port))
            - count_t'(return_valid && return_output == port_index_t'(port));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flags lookup
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_flags
    assign flags[port] = owner_flags[slot_index_t'(flags_slot[port])];
  end

endmodule
