// =============================================================================
// cpr_dd_tables_store.sv : map and gain RAMs, clear, copy-back and APB access
// =============================================================================

module cpr_dd_tables_store
  import cpr_dd_pkg::*;
#(
    parameter int CHANNELS = 256
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               active,
    input  logic                               busy,
    input  logic                               copying,
    input  logic                               slope_active,
    input  logic                               lookup_read,
    input  logic                               lookup_copy,
    input  map_index_t                         lookup_index,
    input  logic                               gain_read,
    input  logic                               gain_read_copy,
    input  logic        [$clog2(CHANNELS)-1:0] gain_channel,
    output map_entry_t                         map_data          [2],
    output gain_entry_t                        gain_data         [2],
    output expect_t                            expect_count      [2],
    output logic                               cleared,
    output logic                               slope_clear_valid,
    output logic        [$clog2(CHANNELS)-1:0] slope_clear_index,
    output logic                               slope_write_valid,
    output logic        [$clog2(CHANNELS)-1:0] slope_write_index,
    output slope_t                             slope_write_data,
    output logic                               slope_access_copy,
    output logic        [$clog2(CHANNELS)-1:0] slope_access_index,
    input  slope_t                             slope_access_data,
    input  logic                               op_valid,
    input  table_op_e                          op,
    input  table_id_e                          table_id,
    input  logic        [  MAP_INDEX_BITS-1:0] index,
    input  logic        [                31:0] write_data,
    output logic                               op_done,
    output logic                               op_error,
    output logic        [                31:0] read_data,
    output logic                               copy_idle
);

  localparam int CHANNEL_BITS = $clog2(CHANNELS);
  localparam int MAP_ENTRY_BITS = $bits(map_entry_t);
  localparam int GAIN_ENTRY_BITS = $bits(gain_entry_t);
  localparam int GAIN_MACRO_DEPTH = (CHANNELS < 1024) ? 256 : 1024;
  localparam int MAP_VALID_BIT = 31;

  typedef logic [CHANNEL_BITS-1:0] channel_t;

  typedef enum logic [2:0] {
    ACCESS_IDLE,
    ACCESS_ISSUE,
    ACCESS_CAPTURE,
    ACCESS_WRITE,
    ACCESS_DONE
  } access_state_e;

  // ---------------------------------------------------------------------------
  // Clear after reset
  // ---------------------------------------------------------------------------
  logic       cleared_q;
  map_index_t clear_index_q;
  logic       clear_channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared_q     <= 1'b0;
      clear_index_q <= '0;
    end else if (!cleared_q) begin
      clear_index_q <= clear_index_q + 1'b1;
      if (clear_index_q == map_index_t'(MAP_ENTRIES - 1)) begin
        cleared_q <= 1'b1;
      end
    end
  end

  assign clear_channel = (clear_index_q < map_index_t'(CHANNELS));
  assign slope_clear_valid = !cleared_q && clear_channel;
  assign slope_clear_index = channel_t'(clear_index_q);

  // ---------------------------------------------------------------------------
  // Reader use of each RAM
  // ---------------------------------------------------------------------------
  logic [1:0] map_reader_use;
  logic [1:0] gain_reader_use;

  for (genvar copy = 0; copy < 2; copy++) begin : g_reader_use
    assign map_reader_use[copy]  = lookup_read && (lookup_copy == 1'(copy));
    assign gain_reader_use[copy] = cleared_q && gain_read && (gain_read_copy == 1'(copy));
  end

  // ---------------------------------------------------------------------------
  // Map copy-back
  // ---------------------------------------------------------------------------
  // Both copies are read together, the shadow for the valid bit that its
  // EXPECT loses, and the shadow is written in the next cycle, so an entry
  // takes two cycles. Lookups read the active copy while the copy-back runs,
  // which leaves the shadow free for the write.
  logic       map_mark;
  logic       map_copy_free;
  logic       map_copy_read;
  map_index_t map_copy_read_index;
  logic       map_copy_write;
  map_index_t map_copy_write_index;
  map_entry_t map_copy_write_data;
  logic       map_copy_old_valid;
  logic       map_copy_idle;

  assign map_copy_free = !map_reader_use[0] && !map_reader_use[1] && !map_copy_write;

  cpr_table_copy #(
      .ENTRIES(MAP_ENTRIES)
  ) u_map_copy (
      .clk        (clk),
      .rst_n      (rst_n),
      .mark_valid (map_mark),
      .mark_index (index),
      .run        (copying),
      .port_free  (map_copy_free),
      .read_valid (map_copy_read),
      .read_index (map_copy_read_index),
      .write_valid(map_copy_write),
      .write_index(map_copy_write_index),
      .idle       (map_copy_idle)
  );

  assign map_copy_write_data = map_data[active];
  assign map_copy_old_valid  = map_data[!active].valid;

  // ---------------------------------------------------------------------------
  // Gain copy-back
  // ---------------------------------------------------------------------------
  // The active copy is read while the entry before is written to the shadow,
  // one entry a cycle. A gain read of the shadow takes the RAM from the
  // write, which then waits in the hold register.
  logic        gain_mark;
  logic        gain_copy_free;
  logic        gain_copy_read;
  channel_t    gain_copy_read_index;
  logic        gain_copy_step;
  channel_t    gain_copy_step_index;
  logic        gain_copy_module_idle;
  logic        gain_copy_write;
  channel_t    gain_copy_write_index;
  gain_entry_t gain_copy_write_data;
  logic        gain_hold_q;
  channel_t    gain_hold_index_q;
  gain_entry_t gain_hold_entry_q;

  assign gain_copy_free = !gain_reader_use[active] && !gain_hold_q
                       && !(gain_copy_step && gain_reader_use[!active]);

  cpr_table_copy #(
      .ENTRIES(CHANNELS)
  ) u_gain_copy (
      .clk        (clk),
      .rst_n      (rst_n),
      .mark_valid (gain_mark),
      .mark_index (channel_t'(index)),
      .run        (copying),
      .port_free  (gain_copy_free),
      .read_valid (gain_copy_read),
      .read_index (gain_copy_read_index),
      .write_valid(gain_copy_step),
      .write_index(gain_copy_step_index),
      .idle       (gain_copy_module_idle)
  );

  assign gain_copy_write = (gain_copy_step || gain_hold_q) && !gain_reader_use[!active];
  assign gain_copy_write_index = gain_hold_q ? gain_hold_index_q : gain_copy_step_index;
  assign gain_copy_write_data = gain_hold_q ? gain_hold_entry_q : gain_data[active];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_hold_q <= 1'b0;
    end else if (gain_copy_step && !gain_copy_write) begin
      gain_hold_q <= 1'b1;
    end else if (gain_copy_write) begin
      gain_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (gain_copy_step && !gain_copy_write) begin
      gain_hold_index_q <= gain_copy_step_index;
      gain_hold_entry_q <= gain_data[active];
    end
  end

  assign copy_idle = map_copy_idle && gain_copy_module_idle && !gain_hold_q;

  logic [1:0] map_copy_use;
  logic [1:0] gain_copy_use;

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy_use
    assign map_copy_use[copy] = map_copy_read || (map_copy_write && (active != 1'(copy)));
    assign gain_copy_use[copy] = (gain_copy_read && (active == 1'(copy)))
                              || (gain_copy_write && (active != 1'(copy)));
  end

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------
  // The operation is held from its request. Map and gain operations wait for
  // a cycle that the readers and the copy-back leave free. A map write reads
  // the shadow entry first, for the valid bit that EXPECT loses.
  access_state_e                      access_state_q;
  table_op_e                          access_op_q;
  table_id_e                          access_table_q;
  logic          [MAP_INDEX_BITS-1:0] access_index_q;
  logic          [              31:0] access_data_q;
  logic                               access_copy_q;
  logic                               access_old_valid_q;
  logic          [              31:0] read_data_q;
  logic                               access_idle;
  logic                               access_ram;
  logic                               access_plain;
  logic                               access_reading;
  logic                               access_writing;
  logic                               access_refuse;
  logic                               access_copy;
  logic                               access_free;
  logic                               access_issue;
  logic                               access_final;
  logic                               map_apb_write;
  logic                               gain_apb_write;
  logic                               issue_read;
  logic                               issue_done;
  map_entry_t                         access_map_entry;
  gain_entry_t                        access_gain_entry;

  assign access_idle = (access_state_q == ACCESS_IDLE);
  assign access_ram = (access_table_q == TABLE_MAP) || (access_table_q == TABLE_GAIN);
  assign access_plain = !access_ram || (access_op_q == TABLE_OP_NONE);
  assign access_reading = (access_op_q == TABLE_OP_READ_ACTIVE)
                       || (access_op_q == TABLE_OP_READ_SHADOW);
  assign access_writing = (access_op_q == TABLE_OP_WRITE);

  assign access_refuse = ((access_writing || (access_op_q == TABLE_OP_READ_SHADOW))
                          && (busy || (access_table_q == TABLE_MEAN)))
                      || ((access_table_q != TABLE_MAP)
                          && (access_index_q >= MAP_INDEX_BITS'(CHANNELS)));

  always_comb begin
    if (access_table_q == TABLE_SLOPE) begin
      access_copy = (access_op_q == TABLE_OP_READ_ACTIVE) ? slope_active : !slope_active;
    end else begin
      access_copy = (access_op_q == TABLE_OP_READ_ACTIVE) ? active : !active;
    end
  end

  always_comb begin
    if (access_table_q == TABLE_MAP) begin
      access_free = !map_reader_use[access_copy] && !map_copy_use[access_copy];
    end else begin
      access_free = !gain_reader_use[access_copy] && !gain_copy_use[access_copy];
    end
  end

  assign access_map_entry = '{valid: access_data_q[MAP_VALID_BIT], base: access_data_q[7:0]};
  assign access_gain_entry = gain_entry_t'(access_data_q[GAIN_ENTRY_BITS-1:0]);

  // First cycle of the operation, once the clear has finished
  assign access_issue = (access_state_q == ACCESS_ISSUE) && cleared_q;
  assign issue_read = access_issue && !access_refuse && !access_plain && access_free
                   && (access_reading || (access_writing && (access_table_q == TABLE_MAP)));
  assign gain_apb_write = access_issue && !access_refuse && access_free && access_writing
                       && (access_table_q == TABLE_GAIN);
  assign slope_write_valid = access_issue && !access_refuse && access_writing
                          && (access_table_q == TABLE_SLOPE);
  assign issue_done = access_issue && (access_refuse || gain_apb_write || slope_write_valid);

  // Second write cycle of a map write
  assign access_final = (access_state_q == ACCESS_WRITE);
  assign map_apb_write = access_final && !access_refuse && access_free;

  assign map_mark = map_apb_write;
  assign gain_mark = gain_apb_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_state_q <= ACCESS_IDLE;
    end else begin
      case (access_state_q)
        ACCESS_IDLE: begin
          if (op_valid) begin
            access_state_q <= ACCESS_ISSUE;
          end
        end
        ACCESS_ISSUE: begin
          if (issue_done) begin
            access_state_q <= ACCESS_IDLE;
          end else if (issue_read) begin
            access_state_q <= ACCESS_CAPTURE;
          end else if (access_issue && access_plain) begin
            access_state_q <= ACCESS_DONE;
          end
        end
        ACCESS_CAPTURE: begin
          access_state_q <= access_writing ? ACCESS_WRITE : ACCESS_DONE;
        end
        ACCESS_WRITE: begin
          if (access_refuse || map_apb_write) begin
            access_state_q <= ACCESS_IDLE;
          end
        end
        default: begin
          access_state_q <= ACCESS_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (access_idle && op_valid) begin
      access_op_q    <= op;
      access_table_q <= table_id;
      access_index_q <= index;
      access_data_q  <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_read) begin
      access_copy_q <= access_copy;
    end
  end

  // Read data, and the shadow valid bit of a map write
  always_ff @(posedge clk) begin
    if (access_issue && access_plain) begin
      read_data_q <= '0;
      if ((access_table_q == TABLE_SLOPE) && (access_op_q != TABLE_OP_NONE)) begin
        read_data_q[SLOPE_BITS-1:0] <= slope_access_data;
      end
    end else if ((access_state_q == ACCESS_CAPTURE) && access_reading) begin
      read_data_q <= '0;
      if (access_table_q == TABLE_MAP) begin
        read_data_q[7:0]           <= map_data[access_copy_q].base;
        read_data_q[MAP_VALID_BIT] <= map_data[access_copy_q].valid;
      end else begin
        read_data_q[GAIN_ENTRY_BITS-1:0] <= gain_data[access_copy_q];
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((access_state_q == ACCESS_CAPTURE) && access_writing) begin
      access_old_valid_q <= map_data[access_copy_q].valid;
    end
  end

  assign op_done = issue_done
                || (access_final && (access_refuse || map_apb_write))
                || (access_state_q == ACCESS_DONE);
  assign op_error = (issue_done || access_final) && access_refuse;
  assign read_data = read_data_q;

  assign slope_write_index = channel_t'(access_index_q);
  assign slope_write_data = access_data_q[SLOPE_BITS-1:0];
  assign slope_access_copy = access_copy;
  assign slope_access_index = channel_t'(access_index_q);

  // ---------------------------------------------------------------------------
  // EXPECT of each copy, moved by every map write and copy
  // ---------------------------------------------------------------------------
  for (genvar copy = 0; copy < 2; copy++) begin : g_expect
    logic    apb_here;
    logic    copy_here;
    logic    gained;
    logic    lost;
    expect_t expect_q;

    assign apb_here = map_apb_write && (access_copy_q == 1'(copy));
    assign copy_here = map_copy_write && (active != 1'(copy));
    assign gained = (apb_here && access_map_entry.valid && !access_old_valid_q)
                 || (copy_here && map_copy_write_data.valid && !map_copy_old_valid);
    assign lost = (apb_here && !access_map_entry.valid && access_old_valid_q)
               || (copy_here && !map_copy_write_data.valid && map_copy_old_valid);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expect_q <= '0;
      end else if (gained) begin
        expect_q <= expect_q + 1'b1;
      end else if (lost) begin
        expect_q <= expect_q - 1'b1;
      end
    end

    assign expect_count[copy] = expect_q;
  end

  // ---------------------------------------------------------------------------
  // RAM ports: clear, readers, copy-back, APB
  // ---------------------------------------------------------------------------
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    logic        map_enable;
    logic        map_write;
    map_index_t  map_address;
    map_entry_t  map_write_data;
    logic        gain_enable;
    logic        gain_write;
    channel_t    gain_address;
    gain_entry_t gain_write_data;
    logic        access_here;

    assign access_here = (issue_read || gain_apb_write) && (access_copy == 1'(copy));

    always_comb begin
      map_enable     = 1'b0;
      map_write      = 1'b0;
      map_address    = lookup_index;
      map_write_data = '0;
      if (!cleared_q) begin
        map_enable  = 1'b1;
        map_write   = 1'b1;
        map_address = clear_index_q;
      end else if (map_reader_use[copy]) begin
        map_enable = 1'b1;
      end else if (map_copy_read) begin
        map_enable  = 1'b1;
        map_address = map_copy_read_index;
      end else if (map_copy_write && (active != 1'(copy))) begin
        map_enable     = 1'b1;
        map_write      = 1'b1;
        map_address    = map_copy_write_index;
        map_write_data = map_copy_write_data;
      end else if (access_here && (access_table_q == TABLE_MAP)) begin
        map_enable  = 1'b1;
        map_address = access_index_q;
      end else if (map_apb_write && (access_copy_q == 1'(copy))) begin
        map_enable     = 1'b1;
        map_write      = 1'b1;
        map_address    = access_index_q;
        map_write_data = access_map_entry;
      end
    end

    always_comb begin
      gain_enable     = 1'b0;
      gain_write      = 1'b0;
      gain_address    = gain_channel;
      gain_write_data = '0;
      if (!cleared_q) begin
        gain_enable  = clear_channel;
        gain_write   = 1'b1;
        gain_address = channel_t'(clear_index_q);
      end else if (gain_reader_use[copy]) begin
        gain_enable = 1'b1;
      end else if (gain_copy_read && (active == 1'(copy))) begin
        gain_enable  = 1'b1;
        gain_address = gain_copy_read_index;
      end else if (gain_copy_write && (active != 1'(copy))) begin
        gain_enable     = 1'b1;
        gain_write      = 1'b1;
        gain_address    = gain_copy_write_index;
        gain_write_data = gain_copy_write_data;
      end else if (access_here && (access_table_q == TABLE_GAIN)) begin
        gain_enable     = 1'b1;
        gain_write      = gain_apb_write;
        gain_address    = channel_t'(access_index_q);
        gain_write_data = access_gain_entry;
      end
    end

    cpr_ram_sp #(
        .WIDTH(MAP_ENTRY_BITS),
        .DEPTH(MAP_ENTRIES)
    ) u_map (
        .clk       (clk),
        .enable    (map_enable),
        .write     (map_write),
        .address   (map_address),
        .write_data(map_write_data),
        .read_data (map_data[copy])
    );

    cpr_ram_sp #(
        .WIDTH      (GAIN_ENTRY_BITS),
        .DEPTH      (CHANNELS),
        .MACRO_DEPTH(GAIN_MACRO_DEPTH)
    ) u_gain (
        .clk       (clk),
        .enable    (gain_enable),
        .write     (gain_write),
        .address   (gain_address),
        .write_data(gain_write_data),
        .read_data (gain_data[copy])
    );
  end

  assign cleared = cleared_q;

endmodule
