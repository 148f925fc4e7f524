// =============================================================================
// cpr_buffer_read_stage.sv : read port staging, issue and response
// =============================================================================

module cpr_buffer_read_stage
  import cpr_pkg::*;
#(
    parameter int NUM_SLOTS = 256,
    parameter int DEPTH     = 8
) (
    input logic  clk,
    input logic  rst_n,
    input bank_t own_bank,

    input  logic        req_valid,
    output logic        req_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // upper bits are zero below 256 slots
    input  slot_t       req_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  beat_index_t req_beat,

    output logic                            bank_read,
    output bank_t                           bank,
    output logic  [$clog2(4*NUM_SLOTS)-1:0] bank_address,
    input  beat_t                           bank_data   [BANKS],

    output logic  rsp_valid,
    output beat_t rsp_data
);

  localparam int SLOT_INDEX_BITS = $clog2(NUM_SLOTS);

  typedef logic [SLOT_INDEX_BITS-1:0] slot_index_t;

  typedef struct packed {
    slot_index_t slot;
    beat_index_t beat;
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

  assign incoming        = '{slot: slot_index_t'(req_slot), beat: req_beat};

  assign req_ready       = rst_n && !full;
  assign accept          = req_valid && req_ready;

  assign candidate       = empty ? incoming : head;
  assign candidate_valid = empty ? accept : 1'b1;

  assign issue           = candidate_valid && (candidate.beat[BANK_BITS-1:0] == own_bank);
  assign push            = accept && !(empty && issue);
  assign pop             = !empty && issue;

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
  // Bank command, RAM access, response
  // ---------------------------------------------------------------------------
  logic  pending_valid;
  bank_t pending_bank;
  logic  response_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_read      <= 1'b0;
      pending_valid  <= 1'b0;
      response_valid <= 1'b0;
    end else begin
      bank_read      <= issue;
      pending_valid  <= bank_read;
      response_valid <= pending_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      bank         <= candidate.beat[BANK_BITS-1:0];
      bank_address <= {candidate.slot, candidate.beat[BEAT_INDEX_BITS-1:BANK_BITS]};
    end
  end

  always_ff @(posedge clk) begin
    if (bank_read) begin
      pending_bank <= bank;
    end
  end

  // The bank output goes through one 8-way select into this register, which
  // is all the logic that fits behind the RAM clock-to-output time
  always_ff @(posedge clk) begin
    if (pending_valid) begin
      rsp_data <= bank_data[pending_bank];
    end
  end

  assign rsp_valid = rst_n && response_valid;

endmodule
