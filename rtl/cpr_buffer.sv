// =============================================================================
// cpr_buffer.sv : shared packet buffer with rotating bank schedule
// =============================================================================

module cpr_buffer
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS   = 4,
    parameter int NUM_STREAMS = 64,
    parameter int NUM_SLOTS   = 256
) (
    input  logic    clk,
    input  logic    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the two caps are used here
    input  config_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    cpr_slot_if.buffer  slot [NUM_PORTS],
    cpr_write_if.buffer write[NUM_PORTS],
    cpr_read_if.buffer  read [NUM_PORTS]
);

  localparam int SLOT_INDEX_BITS = $clog2(NUM_SLOTS);
  localparam int BANK_DEPTH_USED = 4 * NUM_SLOTS;
  localparam int BANK_ADDRESS_BITS = $clog2(BANK_DEPTH_USED);
  localparam int STAGE_DEPTH = 8;
  localparam int READ_PORT_OFFSET = 4;

  typedef logic [SLOT_INDEX_BITS-1:0] slot_index_t;
  typedef logic [BANK_ADDRESS_BITS-1:0] address_t;

  // ---------------------------------------------------------------------------
  // Bank schedule
  // ---------------------------------------------------------------------------
  // Write port p owns bank (p + phase) mod 8 and read port p owns bank
  // (p + 4 + phase) mod 8, so no two ports ever meet on a bank.
  bank_t phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write ports
  // ---------------------------------------------------------------------------
  logic        write_bank_write[NUM_PORTS];
  bank_t       write_bank      [NUM_PORTS];
  address_t    write_address   [NUM_PORTS];
  beat_t       write_data      [NUM_PORTS];
  logic        done_valid      [NUM_PORTS];
  logic        done_release    [NUM_PORTS];
  slot_index_t done_slot       [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_write
    cpr_buffer_write_stage #(
        .NUM_SLOTS(NUM_SLOTS),
        .DEPTH    (STAGE_DEPTH)
    ) u_stage (
        .clk          (clk),
        .rst_n        (rst_n),
        .own_bank     (phase + BANK_BITS'(port)),
        .write_valid  (write[port].valid),
        .write_ready  (write[port].ready),
        .write_slot   (write[port].slot),
        .write_beat   (write[port].beat),
        .write_data   (write[port].data),
        .write_last   (write[port].last),
        .write_release(write[port].release_slot),
        .bank_write   (write_bank_write[port]),
        .bank         (write_bank[port]),
        .bank_address (write_address[port]),
        .bank_data    (write_data[port]),
        .done_valid   (done_valid[port]),
        .done_release (done_release[port]),
        .done_slot    (done_slot[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------
  logic        read_req_valid[NUM_PORTS];
  logic        read_req_ready[NUM_PORTS];
  slot_t       read_req_slot [NUM_PORTS];
  beat_index_t read_req_beat [NUM_PORTS];
  logic        read_bank_read[NUM_PORTS];
  bank_t       read_bank     [NUM_PORTS];
  address_t    read_address  [NUM_PORTS];
  beat_t       bank_data     [    BANKS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_read
    assign read_req_valid[port] = read[port].req_valid;
    assign read_req_slot[port]  = read[port].req_slot;
    assign read_req_beat[port]  = read[port].req_beat;
    assign read[port].req_ready = read_req_ready[port];

    cpr_buffer_read_stage #(
        .NUM_SLOTS(NUM_SLOTS),
        .DEPTH    (STAGE_DEPTH)
    ) u_stage (
        .clk         (clk),
        .rst_n       (rst_n),
        .own_bank    (phase + BANK_BITS'(port + READ_PORT_OFFSET)),
        .req_valid   (read_req_valid[port]),
        .req_ready   (read_req_ready[port]),
        .req_slot    (read_req_slot[port]),
        .req_beat    (read_req_beat[port]),
        .bank_read   (read_bank_read[port]),
        .bank        (read_bank[port]),
        .bank_address(read_address[port]),
        .bank_data   (bank_data),
        .rsp_valid   (read[port].rsp_valid),
        .rsp_data    (read[port].rsp_data)
    );
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // The schedule gives each bank at most one owner per cycle, so the selects
  // below are one-hot and an AND-OR mux is enough.
  for (genvar index = 0; index < BANKS; index++) begin : g_bank
    logic     bank_enable;
    logic     bank_write;
    address_t bank_address;
    beat_t    bank_write_data;

    always_comb begin
      bank_enable     = 1'b0;
      bank_write      = 1'b0;
      bank_address    = '0;
      bank_write_data = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (write_bank_write[port] && write_bank[port] == BANK_BITS'(index)) begin
          bank_enable     = 1'b1;
          bank_write      = 1'b1;
          bank_address    = bank_address | write_address[port];
          bank_write_data = bank_write_data | write_data[port];
        end

        if (read_bank_read[port] && read_bank[port] == BANK_BITS'(index)) begin
          bank_enable  = 1'b1;
          bank_address = bank_address | read_address[port];
        end
      end
    end

    cpr_ram_sp #(
        .WIDTH(BEAT_BITS),
        .DEPTH(BANK_DEPTH_USED)
    ) u_ram (
        .clk       (clk),
        .enable    (bank_enable),
        .write     (bank_write),
        .address   (bank_address),
        .write_data(bank_write_data),
        .read_data (bank_data[index])
    );
  end

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------
  logic        request_valid [NUM_PORTS];
  stream_t     request_stream[NUM_PORTS];
  port_t       request_port  [NUM_PORTS];
  user_flags_t request_flags [NUM_PORTS];
  logic        grant         [NUM_PORTS];
  slot_t       grant_slot    [NUM_PORTS];
  logic        refuse        [NUM_PORTS];
  logic        free_valid    [NUM_PORTS];
  logic        free_ready    [NUM_PORTS];
  slot_t       free_slot     [NUM_PORTS];
  slot_t       flags_slot    [NUM_PORTS];
  user_flags_t flags         [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_links
    assign request_valid[port]   = slot[port].req_valid;
    assign request_stream[port]  = slot[port].req_stream;
    assign request_port[port]    = slot[port].req_port;
    assign request_flags[port]   = slot[port].req_flags;
    assign slot[port].grant      = grant[port];
    assign slot[port].grant_slot = grant_slot[port];
    assign slot[port].refuse     = refuse[port];

    assign free_valid[port]      = read[port].free_valid;
    assign free_slot[port]       = read[port].free_slot;
    assign read[port].free_ready = free_ready[port];
    assign flags_slot[port]      = read[port].flags_slot;
    assign read[port].flags      = flags[port];
  end

  cpr_buffer_freelist #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_SLOTS  (NUM_SLOTS)
  ) u_freelist (
      .clk         (clk),
      .rst_n       (rst_n),
      .stream_cap  (cfg.stream_cap),
      .output_cap  (cfg.output_cap),
      .req_valid   (request_valid),
      .req_stream  (request_stream),
      .req_port    (request_port),
      .req_flags   (request_flags),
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

endmodule
