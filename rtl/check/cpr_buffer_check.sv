// =============================================================================
// cpr_buffer_check.sv : slot ownership and bank schedule assertions
// =============================================================================

module cpr_buffer_check
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS   = 4,
    parameter int NUM_STREAMS = 64,
    parameter int NUM_SLOTS   = 256
) (
    input logic                clk,
    input logic                rst_n,
    input logic  [SLOT_BITS:0] stream_cap,
    input logic  [SLOT_BITS:0] output_cap,
    input bank_t               phase,

    input logic    request_valid [NUM_PORTS],
    input stream_t request_stream[NUM_PORTS],
    input port_t   request_port  [NUM_PORTS],
    input logic    grant         [NUM_PORTS],
    input slot_t   grant_slot    [NUM_PORTS],
    input logic    refuse        [NUM_PORTS],

    input logic                            write_bank_write[NUM_PORTS],
    input bank_t                           write_bank      [NUM_PORTS],
    input logic  [$clog2(4*NUM_SLOTS)-1:0] write_address   [NUM_PORTS],
    input logic                            done_valid      [NUM_PORTS],
    input logic                            done_release    [NUM_PORTS],
    input logic  [  $clog2(NUM_SLOTS)-1:0] done_slot       [NUM_PORTS],

    input logic                            read_req_valid[NUM_PORTS],
    input logic                            read_req_ready[NUM_PORTS],
    input slot_t                           read_req_slot [NUM_PORTS],
    input logic                            read_bank_read[NUM_PORTS],
    input bank_t                           read_bank     [NUM_PORTS],
    input logic  [$clog2(4*NUM_SLOTS)-1:0] read_address  [NUM_PORTS],

    input logic  free_valid[NUM_PORTS],
    input logic  free_ready[NUM_PORTS],
    input slot_t free_slot [NUM_PORTS],

    input logic [        NUM_SLOTS-1:0] pool,
    input logic [        NUM_SLOTS-1:0] writing,
    input logic [        NUM_SLOTS-1:0] freed,
    input logic                         candidate_valid,
    input logic [$clog2(NUM_SLOTS)-1:0] candidate,
    input logic                         return_valid,
    input logic [$clog2(NUM_SLOTS)-1:0] return_slot,
    input logic [          SLOT_BITS:0] stream_count   [NUM_STREAMS],
    input logic [          SLOT_BITS:0] output_count   [  NUM_PORTS]
);

  localparam int SLOT_INDEX_BITS = $clog2(NUM_SLOTS);
  localparam int STREAM_INDEX_BITS = $clog2(NUM_STREAMS);
  localparam int PORT_INDEX_BITS = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  typedef logic [SLOT_INDEX_BITS-1:0] slot_index_t;
  typedef logic [STREAM_INDEX_BITS-1:0] stream_index_t;
  typedef logic [PORT_INDEX_BITS-1:0] port_index_t;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_WRITING,
    SLOT_STORED,
    SLOT_FREED_WRITING
  } slot_state_e;

  // ---------------------------------------------------------------------------
  // Reference slot model
  // ---------------------------------------------------------------------------
  // Built from port events only. SLOT_FREE covers a slot that is logically
  // free but may still sit in the return stage of the design.
  slot_state_e                  state             [  NUM_SLOTS];
  int unsigned                  writer            [  NUM_SLOTS];
  int unsigned                  owner_stream      [  NUM_SLOTS];
  int unsigned                  owner_output      [  NUM_SLOTS];
  logic        [SLOT_BEATS-1:0] written           [  NUM_SLOTS];
  int unsigned                  outstanding       [  NUM_SLOTS];
  int unsigned                  model_stream_count[NUM_STREAMS];
  int unsigned                  model_output_count[  NUM_PORTS];
  bank_t                        previous_phase;

  // Bank address is {slot, beat / 8} and the bank is beat mod 8
  function automatic slot_index_t address_slot(input logic [SLOT_INDEX_BITS+1:0] address);
    return slot_index_t'(address >> 2);
  endfunction

  function automatic beat_index_t address_beat(input logic [SLOT_INDEX_BITS+1:0] address,
                                               input bank_t bank);
    return beat_index_t'({address, bank});
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        state[slot]       <= SLOT_FREE;
        written[slot]     <= '0;
        outstanding[slot] <= 0;
      end
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        model_stream_count[stream] <= 0;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        model_output_count[port] <= 0;
      end
      previous_phase <= '0;
    end else begin
      previous_phase <= phase;

      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        logic granted;
        logic done;
        logic released;
        logic freed_now;
        int   reads_in;
        int   reads_out;

        granted   = 1'b0;
        done      = 1'b0;
        released  = 1'b0;
        freed_now = 1'b0;
        reads_in  = 0;
        reads_out = 0;

        for (int port = 0; port < NUM_PORTS; port++) begin
          if (grant[port] && slot_index_t'(grant_slot[port]) == slot_index_t'(slot)) begin
            granted = 1'b1;
            writer[slot]       <= port;
            owner_stream[slot] <= int'(request_stream[port]);
            owner_output[slot] <= int'(request_port[port]);
          end

          if (done_valid[port] && done_slot[port] == slot_index_t'(slot)) begin
            done     = 1'b1;
            released = released || done_release[port];
          end

          if (free_valid[port] && free_ready[port] &&
              slot_index_t'(free_slot[port]) == slot_index_t'(slot)) begin
            freed_now = 1'b1;
          end

          if (read_req_valid[port] && read_req_ready[port] &&
              slot_index_t'(read_req_slot[port]) == slot_index_t'(slot)) begin
            reads_in++;
          end

          if (read_bank_read[port] && address_slot(read_address[port]) == slot_index_t'(slot)) begin
            reads_out++;
          end

          if (write_bank_write[port] && address_slot(
                  write_address[port]
              ) == slot_index_t'(slot)) begin
            written[slot][address_beat(write_address[port], write_bank[port])] <= 1'b1;
          end
        end

        outstanding[slot] <= outstanding[slot] + reads_in - reads_out;

        case (state[slot])
          SLOT_FREE: begin
            if (granted) begin
              state[slot]   <= SLOT_WRITING;
              written[slot] <= '0;
            end
          end
          SLOT_WRITING: begin
            if (released || (done && freed_now)) begin
              state[slot] <= SLOT_FREE;
            end else if (done) begin
              state[slot] <= SLOT_STORED;
            end else if (freed_now) begin
              state[slot] <= SLOT_FREED_WRITING;
            end
          end
          SLOT_STORED: begin
            if (released || freed_now) begin
              state[slot] <= SLOT_FREE;
            end
          end
          default: begin
            if (done) begin
              state[slot] <= SLOT_FREE;
            end
          end
        endcase
      end

      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        int change;
        change = 0;
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (grant[port] && int'(request_stream[port]) == stream) begin
            change++;
          end
        end
        if (return_valid && owner_stream[return_slot] == stream) begin
          change--;
        end
        model_stream_count[stream] <= model_stream_count[stream] + change;
      end

      for (int output_port = 0; output_port < NUM_PORTS; output_port++) begin
        int change;
        change = 0;
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (grant[port] && int'(request_port[port]) == output_port) begin
            change++;
          end
        end
        if (return_valid && owner_output[return_slot] == output_port) begin
          change--;
        end
        model_output_count[output_port] <= model_output_count[output_port] + change;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] grant_vector;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      grant_vector[port] = grant[port];
    end
  end

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_vector));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) grant[port] |-> request_valid[port]);

    a_grant_free_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant[port] |-> (32'(grant_slot[port]) < NUM_SLOTS) &&
                      (state[slot_index_t'(grant_slot[port])] == SLOT_FREE));

    a_request_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      request_valid[port] |-> (32'(request_stream[port]) < NUM_STREAMS) &&
                              (32'(request_port[port]) < NUM_PORTS));

    a_stream_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant[port] |->
        model_stream_count[stream_index_t'(request_stream[port])] < 32'(stream_cap));

    a_output_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant[port] |->
        model_output_count[port_index_t'(request_port[port])] < 32'(output_cap));

    // -------------------------------------------------------------------------
    // Refusals
    // -------------------------------------------------------------------------
    logic at_cap;

    assign at_cap =
        (model_stream_count[stream_index_t'(request_stream[port])] >= 32'(stream_cap)) ||
        (model_output_count[port_index_t'(request_port[port])] >= 32'(output_cap));

    a_refuse_reset :
    assert property (@(posedge clk) !rst_n |-> !refuse[port]);

    a_refuse_requested :
    assert property (@(posedge clk) disable iff (!rst_n) refuse[port] |-> request_valid[port]);

    a_refuse_not_granted :
    assert property (@(posedge clk) disable iff (!rst_n) refuse[port] |-> !grant[port]);

    a_refuse_at_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      request_valid[port] |-> refuse[port] == at_cap);

    // -------------------------------------------------------------------------
    // Bank accesses
    // -------------------------------------------------------------------------
    a_write_schedule :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_bank_write[port] |-> write_bank[port] == previous_phase + bank_t'(port));

    a_read_schedule :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_bank_read[port] |-> read_bank[port] == previous_phase + bank_t'(port + 4));

    a_write_owned_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_bank_write[port] |->
        (state[address_slot(
        write_address[port]
    )] inside {SLOT_WRITING, SLOT_FREED_WRITING}) && (writer[address_slot(
        write_address[port]
    )] == port));

    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_bank_read[port] |->
        (state[address_slot(
        read_address[port]
    )] inside {SLOT_WRITING, SLOT_STORED}) && written[address_slot(
        read_address[port]
    )][address_beat(
        read_address[port], read_bank[port]
    )]);

    a_done_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      done_valid[port] |-> (state[done_slot[port]] != SLOT_FREE) && (writer[done_slot[port]] == port));

    a_release_not_freed :
    assert property (@(posedge clk) disable iff (!rst_n)
      done_release[port] |-> state[done_slot[port]] inside {SLOT_WRITING, SLOT_STORED});

    // -------------------------------------------------------------------------
    // Frees
    // -------------------------------------------------------------------------
    a_free_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_valid[port] |-> 32'(free_slot[port]) < NUM_SLOTS);

    a_free_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_valid[port] && free_ready[port] |->
        state[slot_index_t'(free_slot[port])] inside {SLOT_WRITING, SLOT_STORED});

    a_free_no_reads :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_valid[port] && free_ready[port] |-> outstanding[slot_index_t'(free_slot[port])] == 0);

    a_output_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(output_count[port]) == model_output_count[port]);
  end

  // ---------------------------------------------------------------------------
  // Bank exclusivity
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [2*NUM_PORTS-1:0] users;

    always_comb begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        users[port] = write_bank_write[port] && write_bank[port] == bank_t'(bank);
        users[NUM_PORTS+port] = read_bank_read[port] && read_bank[port] == bank_t'(bank);
      end
    end

    a_one_user :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(users));
  end

  // ---------------------------------------------------------------------------
  // Slot states
  // ---------------------------------------------------------------------------
  // Each slot is in exactly one of: pool, grant candidate, allocated (held
  // by an owner or waiting for its return), return stage.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic in_candidate;
    logic in_return;
    logic allocated;

    assign in_candidate = candidate_valid && candidate == slot_index_t'(slot);
    assign in_return    = return_valid && return_slot == slot_index_t'(slot);
    assign allocated    = (state[slot] != SLOT_FREE) || freed[slot];

    a_one_state:
    assert property (@(posedge clk) disable iff (!rst_n) $onehot(
        {pool[slot], in_candidate, in_return, allocated}
    ));

    a_writing :
    assert property (@(posedge clk) disable iff (!rst_n)
      writing[slot] == (state[slot] inside {SLOT_WRITING, SLOT_FREED_WRITING}));

    a_freed_writing :
    assert property (@(posedge clk) disable iff (!rst_n)
      (freed[slot] && writing[slot]) == (state[slot] == SLOT_FREED_WRITING));
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    a_stream_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(stream_count[stream]) == model_stream_count[stream]);
  end

endmodule
