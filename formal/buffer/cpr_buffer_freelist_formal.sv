// =============================================================================
// cpr_buffer_freelist_formal.sv : slot conservation proof of the free list
// =============================================================================

module cpr_buffer_freelist_formal
  import cpr_pkg::*;
#(
  parameter int NUM_PORTS   = 2,
  parameter int NUM_STREAMS = 4,
  parameter int NUM_SLOTS   = 8
) (
  input logic               clk,
  input logic               rst_n,
  input logic [SLOT_BITS:0] stream_cap,
  input logic [SLOT_BITS:0] output_cap,

  input logic        req_valid [NUM_PORTS],
  input stream_t     req_stream[NUM_PORTS],
  input port_t       req_port  [NUM_PORTS],
  input user_flags_t req_flags [NUM_PORTS],

  input logic                         done_valid  [NUM_PORTS],
  input logic                         done_release[NUM_PORTS],
  input logic [$clog2(NUM_SLOTS)-1:0] done_slot   [NUM_PORTS],

  input logic  free_valid[NUM_PORTS],
  input slot_t free_slot [NUM_PORTS],
  input slot_t flags_slot[NUM_PORTS]
);

  localparam int SLOT_INDEX_BITS = $clog2(NUM_SLOTS);
  localparam int STREAM_INDEX_BITS = $clog2(NUM_STREAMS);
  localparam int PORT_INDEX_BITS = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int COUNT_BITS = SLOT_BITS + 1;

  typedef logic [SLOT_INDEX_BITS-1:0] slot_index_t;
  typedef logic [STREAM_INDEX_BITS-1:0] stream_index_t;
  typedef logic [PORT_INDEX_BITS-1:0] port_index_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  // Slot life seen from the write ports and the egress frees
  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_OPEN,
    SLOT_WRITTEN,
    SLOT_FREED_OPEN
  } slot_state_e;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic        grant     [NUM_PORTS];
  slot_t       grant_slot[NUM_PORTS];
  logic        refuse    [NUM_PORTS];
  logic        free_ready[NUM_PORTS];
  user_flags_t flags     [NUM_PORTS];

  cpr_buffer_freelist #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS),
    .NUM_SLOTS  (NUM_SLOTS)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .stream_cap  (stream_cap),
    .output_cap  (output_cap),
    .req_valid   (req_valid),
    .req_stream  (req_stream),
    .req_port    (req_port),
    .req_flags   (req_flags),
    .grant       (grant),
    .grant_slot  (grant_slot),
    .refuse      (refuse),
    .done_valid  (done_valid),
    .done_release(done_release),
    .done_slot   (done_slot),
    .free_valid  (free_valid),
    .free_ready  (free_ready),
    .free_slot   (free_slot),
    .flags_slot  (flags_slot),
    .flags       (flags)
  );

  logic [NUM_SLOTS-1:0] pool;
  logic [NUM_SLOTS-1:0] writing;
  logic [NUM_SLOTS-1:0] freed;
  logic                 candidate_valid;
  slot_index_t          candidate;
  logic                 return_valid;
  slot_index_t          return_slot;
  count_t               stream_count[NUM_STREAMS];
  count_t               output_count[NUM_PORTS];

  assign pool            = dut.pool;
  assign writing         = dut.writing;
  assign freed           = dut.freed;
  assign candidate_valid = dut.candidate_valid;
  assign candidate       = dut.candidate;
  assign return_valid    = dut.return_valid;
  assign return_slot     = dut.return_slot;
  assign stream_count    = dut.stream_count;
  assign output_count    = dut.output_count;

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot states from port events
  // ---------------------------------------------------------------------------
  slot_state_e   state       [NUM_SLOTS];
  port_index_t   writer      [NUM_SLOTS];
  stream_index_t owner_stream[NUM_SLOTS];
  port_index_t   owner_output[NUM_SLOTS];

  logic [NUM_SLOTS-1:0] granted_now;
  logic [NUM_SLOTS-1:0] last_done_now;
  logic [NUM_SLOTS-1:0] release_done_now;
  logic [NUM_SLOTS-1:0] free_now;

  always_comb begin
    granted_now      = '0;
    last_done_now    = '0;
    release_done_now = '0;
    free_now         = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (grant[port]) begin
        granted_now[slot_index_t'(grant_slot[port])] = 1'b1;
      end
      if (done_valid[port] && !done_release[port]) begin
        last_done_now[done_slot[port]] = 1'b1;
      end
      if (done_valid[port] && done_release[port]) begin
        release_done_now[done_slot[port]] = 1'b1;
      end
      if (free_valid[port] && free_ready[port]) begin
        free_now[slot_index_t'(free_slot[port])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        state[slot] <= SLOT_FREE;
      end
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        case (state[slot])
          SLOT_FREE: begin
            if (granted_now[slot]) begin
              state[slot] <= SLOT_OPEN;
            end
          end
          SLOT_OPEN: begin
            if (release_done_now[slot]) begin
              state[slot] <= SLOT_FREE;
            end else if (last_done_now[slot]) begin
              state[slot] <= SLOT_WRITTEN;
            end else if (free_now[slot]) begin
              state[slot] <= SLOT_FREED_OPEN;
            end
          end
          SLOT_WRITTEN: begin
            if (release_done_now[slot] || free_now[slot]) begin
              state[slot] <= SLOT_FREE;
            end
          end
          default: begin
            if (last_done_now[slot]) begin
              state[slot] <= SLOT_FREE;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (grant[port]) begin
        writer[slot_index_t'(grant_slot[port])]       <= port_index_t'(port);
        owner_stream[slot_index_t'(grant_slot[port])] <= stream_index_t'(req_stream[port]);
        owner_output[slot_index_t'(grant_slot[port])] <= port_index_t'(req_port[port]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port contracts
  // ---------------------------------------------------------------------------
  // The write stage of port p reports done for a slot of its own ingress:
  // once for the last beat, once for a release token, release last. The
  // egress frees a slot whose packet was handed over, at most once, and one
  // event ends a slot in a cycle.
  always_comb begin
    if (started) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (req_valid[port]) begin
          assume (32'(req_stream[port]) < NUM_STREAMS);
          assume (32'(req_port[port]) < NUM_PORTS);
        end

        if (done_valid[port]) begin
          assume (state[done_slot[port]] != SLOT_FREE);
          assume (writer[done_slot[port]] == port_index_t'(port));
          if (done_release[port]) begin
            assume (state[done_slot[port]] inside {SLOT_OPEN, SLOT_WRITTEN});
          end else begin
            assume (state[done_slot[port]] inside {SLOT_OPEN, SLOT_FREED_OPEN});
          end
        end

        if (free_valid[port]) begin
          assume (32'(free_slot[port]) < NUM_SLOTS);
          assume (state[slot_index_t'(free_slot[port])] inside {SLOT_OPEN, SLOT_WRITTEN});
        end

        assume (32'(flags_slot[port]) < NUM_SLOTS);
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int other = 0; other < NUM_PORTS; other++) begin
          if (done_valid[port] && free_valid[other]) begin
            assume (done_slot[port] != slot_index_t'(free_slot[other]));
          end
          if (other > port && free_valid[port] && free_valid[other]) begin
            assume (free_slot[port] != free_slot[other]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot conservation
  // ---------------------------------------------------------------------------
  logic [NUM_SLOTS-1:0] allocated;
  logic [NUM_SLOTS-1:0] in_candidate;
  logic [NUM_SLOTS-1:0] in_return;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      allocated[slot]    = (state[slot] != SLOT_FREE) || freed[slot];
      in_candidate[slot] = candidate_valid && (candidate == slot_index_t'(slot));
      in_return[slot]    = return_valid && (return_slot == slot_index_t'(slot));
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        // Exactly one of pool, candidate, return stage, allocated
        assert (3'(pool[slot]) + 3'(in_candidate[slot]) + 3'(in_return[slot])
                + 3'(allocated[slot]) == 3'd1);

        // Staged writes are tracked until the last beat or release is done
        assert (writing[slot] == (state[slot] inside {SLOT_OPEN, SLOT_FREED_OPEN}));

        // Held back for its return exactly when its owner has let it go
        if (freed[slot]) begin
          assert (state[slot] inside {SLOT_FREE, SLOT_FREED_OPEN});
        end
        if (state[slot] == SLOT_FREED_OPEN) begin
          assert (freed[slot]);
        end
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (grant[port]) begin
          assert (req_valid[port]);
          assert (32'(grant_slot[port]) < NUM_SLOTS);
          assert (state[slot_index_t'(grant_slot[port])] == SLOT_FREE);
          assert (!freed[slot_index_t'(grant_slot[port])]);
        end
        for (int other = port + 1; other < NUM_PORTS; other++) begin
          assert (!(grant[port] && grant[other]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream and output counts against the caps
  // ---------------------------------------------------------------------------
  // A slot counts for its owner from the grant until it leaves the return
  // stage, so the caps are never exceeded while a slot is on its way back.
  count_t model_stream_count[NUM_STREAMS];
  count_t model_output_count[NUM_PORTS];

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      model_stream_count[stream] = '0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      model_output_count[port] = '0;
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (allocated[slot] || in_return[slot]) begin
        for (int stream = 0; stream < NUM_STREAMS; stream++) begin
          if (owner_stream[slot] == stream_index_t'(stream)) begin
            model_stream_count[stream]++;
          end
        end
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (owner_output[slot] == port_index_t'(port)) begin
            model_output_count[port]++;
          end
        end
      end
    end
  end

  stream_index_t design_stream[NUM_SLOTS];
  port_index_t   design_output[NUM_SLOTS];

  assign design_stream = dut.owner_stream;
  assign design_output = dut.owner_port;

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (allocated[slot] || in_return[slot]) begin
          assert (design_stream[slot] == owner_stream[slot]);
          assert (design_output[slot] == owner_output[slot]);
        end
      end
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        assert (stream_count[stream] == model_stream_count[stream]);
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert (output_count[port] == model_output_count[port]);
        if (grant[port]) begin
          assert (model_stream_count[stream_index_t'(req_stream[port])] < stream_cap);
          assert (model_output_count[port_index_t'(req_port[port])] < output_cap);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Refusals
  // ---------------------------------------------------------------------------
  // A request is refused in exactly the cycles its stream or output is at
  // its cap, whether a slot is free or not, and never together with a grant.
  logic [NUM_PORTS-1:0] at_cap;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      at_cap[port] = (model_stream_count[stream_index_t'(req_stream[port])] >= stream_cap) ||
                     (model_output_count[port_index_t'(req_port[port])] >= output_cap);
    end
  end

  always_ff @(posedge clk) begin
    if (started) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!rst_n) begin
          assert (!refuse[port]);
        end else begin
          assert (!refuse[port] || req_valid[port]);
          assert (!(refuse[port] && grant[port]));
          if (req_valid[port]) begin
            assert (refuse[port] == at_cap[port]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flags follow the slot owner
  // ---------------------------------------------------------------------------
  user_flags_t owner_flags [NUM_SLOTS];
  user_flags_t design_flags[NUM_SLOTS];

  assign design_flags = dut.owner_flags;

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (grant[port]) begin
        owner_flags[slot_index_t'(grant_slot[port])] <= req_flags[port];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (allocated[slot]) begin
          assert (design_flags[slot] == owner_flags[slot]);
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (allocated[slot_index_t'(flags_slot[port])]) begin
          assert (flags[port] == owner_flags[slot_index_t'(flags_slot[port])]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        cover (grant[port] && grant_slot[port] == '0 && $past(return_valid));
      end
      cover (return_valid && freed == '0 && writing != '0);
      cover (refuse[0] && candidate_valid && $past(grant[1]));
      cover (req_valid[0] && !refuse[0] && !grant[0] && !candidate_valid && $past(refuse[0]));
      cover (&(~pool) && !candidate_valid);
    end
  end

endmodule
