// =============================================================================
// cpr_buffer_write_stage.sv : write port staging and bank issue
// =============================================================================

module cpr_buffer_write_stage
  import cpr_pkg::*;
#(
    parameter int NUM_SLOTS = 256,
    parameter int DEPTH     = 8
) (
    input logic  clk,
    input logic  rst_n,
    input bank_t own_bank,

    input  logic        write_valid,
    output logic        write_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // upper bits are zero below 256 slots
    input  slot_t       write_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  beat_index_t write_beat,
    input  beat_t       write_data,
    input  logic        write_last,
    input  logic        write_release,

    output logic                            bank_write,
    output bank_t                           bank,
    output logic  [$clog2(4*NUM_SLOTS)-1:0] bank_address,
    output beat_t                           bank_data,

    output logic                         done_valid,
    output logic                         done_release,
    output logic [$clog2(NUM_SLOTS)-1:0] done_slot
);

  localparam int SLOT_INDEX_BITS = $clog2(NUM_SLOTS);

  typedef logic [SLOT_INDEX_BITS-1:0] slot_index_t;

  typedef struct packed {
    slot_index_t slot;
    beat_index_t beat;
    logic        last;
    logic        release_slot;
    beat_t       data;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Staging FIFO with bypass
  // ---------------------------------------------------------------------------
  entry_t incoming;
  entry_t head;
  entry_t candidate;
  logic   empty;
  logic   full;
  logic   accept;
  logic   candidate_valid;
  logic   issue;
  logic   push;
  logic   pop;

  assign incoming = '{
          slot: slot_index_t'(write_slot),
          beat: write_beat,
          last: write_last,
          release_slot: write_release,
          data: write_data
      };

  assign write_ready = rst_n && !full;
  assign accept = write_valid && write_ready;

  // An empty FIFO lets the incoming entry go straight to its bank
  assign candidate = empty ? incoming : head;
  assign candidate_valid = empty ? accept : 1'b1;

  // A release token needs no bank and leaves at once
  assign issue = candidate_valid && (candidate.release_slot ||
                                     candidate.beat[BANK_BITS-1:0] == own_bank);
  assign push = accept && !(empty && issue);
  assign pop = !empty && issue;

  cpr_buffer_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(incoming),
      .pop      (pop),
      .head     (head),
      .empty    (empty),
      .full     (full)
  );

  // ---------------------------------------------------------------------------
  // Bank command
  // ---------------------------------------------------------------------------
  logic command_valid;
  logic command_write;
  logic command_last;
  logic command_release;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_valid <= 1'b0;
    end else begin
      command_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      command_write   <= !candidate.release_slot;
      command_last    <= candidate.last;
      command_release <= candidate.release_slot;
      bank            <= candidate.beat[BANK_BITS-1:0];
      bank_address    <= {candidate.slot, candidate.beat[BEAT_INDEX_BITS-1:BANK_BITS]};
      done_slot       <= candidate.slot;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && !candidate.release_slot) begin
      bank_data <= candidate.data;
    end
  end

  assign bank_write   = command_valid && command_write;
  assign done_valid   = command_valid && (command_last || command_release);
  assign done_release = command_valid && command_release;

endmodule
