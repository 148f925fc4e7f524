// =============================================================================
// cpr_fdw_tables_store.sv : table RAMs, clear, copy-back and APB access
// =============================================================================

module cpr_fdw_tables_store
  import cpr_fdw_pkg::*;
#(
    parameter int MAP_DEPTH   = MAP_ENTRIES,
    parameter int MODEL_DEPTH = ANTENNAS
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              active,
    input  logic                              busy,
    input  logic                              copying,
    input  logic                              lookup_read,
    input  logic                              lookup_copy,
    // A reduced build leaves the high index bits unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_index_t                        lookup_index,
    input  logic                              model_read,
    input  logic                              model_copy,
    input  antenna_t                          model_antenna,
    /* verilator lint_on UNUSEDSIGNAL */
    output map_entry_t                        map_data          [2],
    output model_entry_t                      model_data        [2],
    input  logic                              access_valid,
    input  table_op_e                         access_op,
    input  logic                              access_model,
    input  logic         [MAP_INDEX_BITS-1:0] access_index,
    input  model_entry_t                      access_write_model,
    input  map_entry_t                        access_write_map,
    output logic                              access_done,
    output logic                              access_refused,
    output model_entry_t                      access_read_model,
    output map_entry_t                        access_read_map,
    output logic                              cleared,
    output logic                              copy_idle
);

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_OPERATE,
    ACCESS_CAPTURE,
    ACCESS_DONE
  } access_state_e;

  localparam int MAP_ADDRESS_BITS = $clog2(MAP_DEPTH);
  localparam int MODEL_ADDRESS_BITS = $clog2(MODEL_DEPTH);

  typedef logic [MAP_ADDRESS_BITS-1:0] map_address_t;
  typedef logic [MODEL_ADDRESS_BITS-1:0] model_address_t;

  // ---------------------------------------------------------------------------
  // Clear after reset
  // ---------------------------------------------------------------------------
  logic       cleared_q;
  map_index_t clear_index_q;
  logic       clear_model;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared_q     <= 1'b0;
      clear_index_q <= '0;
    end else if (!cleared_q) begin
      clear_index_q <= clear_index_q + 1'b1;
      if (clear_index_q == map_index_t'(MAP_DEPTH - 1)) begin
        cleared_q <= 1'b1;
      end
    end
  end

  assign clear_model = (clear_index_q < map_index_t'(MODEL_DEPTH));

  // ---------------------------------------------------------------------------
  // Weight path use of each RAM
  // ---------------------------------------------------------------------------
  logic [1:0] map_weight_use;
  logic [1:0] model_weight_use;

  for (genvar copy = 0; copy < 2; copy++) begin : g_weight_use
    assign map_weight_use[copy]   = lookup_read && (lookup_copy == 1'(copy));
    assign model_weight_use[copy] = model_read && (model_copy == 1'(copy));
  end

  // ---------------------------------------------------------------------------
  // Copy-back, active to shadow, in cycles free of the weight path
  // ---------------------------------------------------------------------------
  logic           map_mark;
  logic           model_mark;
  logic           map_copy_read;
  logic           map_copy_write;
  map_address_t   map_copy_read_index;
  map_address_t   map_copy_write_index;
  logic           model_copy_read;
  logic           model_copy_write;
  model_address_t model_copy_read_index;
  model_address_t model_copy_write_index;
  logic           map_copy_idle;
  logic           model_copy_idle;

  cpr_fdw_tables_copy #(
      .ENTRIES(MAP_DEPTH)
  ) u_map_copy (
      .clk        (clk),
      .rst_n      (rst_n),
      .mark_valid (map_mark),
      .mark_index (access_index[MAP_ADDRESS_BITS-1:0]),
      .run        (copying),
      .port_free  (!map_weight_use[active]),
      .read_valid (map_copy_read),
      .read_index (map_copy_read_index),
      .write_valid(map_copy_write),
      .write_index(map_copy_write_index),
      .idle       (map_copy_idle)
  );

  cpr_fdw_tables_copy #(
      .ENTRIES(MODEL_DEPTH)
  ) u_model_copy (
      .clk        (clk),
      .rst_n      (rst_n),
      .mark_valid (model_mark),
      .mark_index (access_index[MODEL_ADDRESS_BITS-1:0]),
      .run        (copying),
      .port_free  (!model_weight_use[active]),
      .read_valid (model_copy_read),
      .read_index (model_copy_read_index),
      .write_valid(model_copy_write),
      .write_index(model_copy_write_index),
      .idle       (model_copy_idle)
  );

  assign copy_idle = map_copy_idle && model_copy_idle;

  logic [1:0] map_copy_use;
  logic [1:0] model_copy_use;

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy_use
    assign map_copy_use[copy] = (map_copy_read && (active == 1'(copy)))
                             || (map_copy_write && (active != 1'(copy)));
    assign model_copy_use[copy] = (model_copy_read && (active == 1'(copy)))
                               || (model_copy_write && (active != 1'(copy)));
  end

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------
  // A read that finds its RAM free starts in the first access cycle. Every
  // other operation waits for the operate state, where writes and refusals
  // complete, so that busy is taken just before their completing edge.
  access_state_e access_state_q;
  logic          access_copy_q;
  logic          access_model_q;
  logic          access_copy;
  logic          access_port_free;
  logic          access_refuse;
  logic          access_request;
  logic          access_operate;
  logic          access_reading;
  logic          access_issue;
  logic          access_write;
  logic          access_read;
  logic          access_capture;

  assign access_copy = (access_op == TABLE_OP_READ_ACTIVE) ? active : !active;
  assign access_port_free = access_model
                          ? !model_weight_use[access_copy] && !model_copy_use[access_copy]
                          : !map_weight_use[access_copy] && !map_copy_use[access_copy];

  assign access_refuse = (access_model && (access_index >= MAP_INDEX_BITS'(ANTENNAS)))
                      || (busy && ((access_op == TABLE_OP_WRITE)
                                || (access_op == TABLE_OP_READ_SHADOW)));

  // An operation starts only once the clear has finished
  assign access_request = (access_state_q == ACCESS_IDLE) && access_valid && cleared_q;
  assign access_operate = (access_state_q == ACCESS_OPERATE);
  assign access_reading = (access_op == TABLE_OP_READ_ACTIVE)
                       || (access_op == TABLE_OP_READ_SHADOW);

  assign access_issue = !access_refuse && access_port_free
                     && ((access_request && access_reading)
                      || (access_operate && (access_op != TABLE_OP_NONE)));
  assign access_write = access_issue && (access_op == TABLE_OP_WRITE);
  assign access_read = access_issue && access_reading;
  assign access_capture = (access_state_q == ACCESS_CAPTURE);

  assign map_mark = access_write && !access_model;
  assign model_mark = access_write && access_model;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_state_q <= ACCESS_IDLE;
      access_copy_q  <= 1'b0;
      access_model_q <= 1'b0;
    end else begin
      if (access_read) begin
        access_copy_q  <= access_copy;
        access_model_q <= access_model;
      end

      case (access_state_q)
        ACCESS_IDLE: begin
          if (access_read) begin
            access_state_q <= ACCESS_CAPTURE;
          end else if (access_request) begin
            access_state_q <= ACCESS_OPERATE;
          end
        end
        ACCESS_OPERATE: begin
          if (access_read) begin
            access_state_q <= ACCESS_CAPTURE;
          end else if (access_done) begin
            access_state_q <= ACCESS_IDLE;
          end
        end
        ACCESS_CAPTURE: begin
          access_state_q <= ACCESS_DONE;
        end
        default: begin
          access_state_q <= ACCESS_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (access_capture && !access_model_q) begin
      access_read_map <= map_data[access_copy_q];
    end
  end

  always_ff @(posedge clk) begin
    if (access_capture && access_model_q) begin
      access_read_model <= model_data[access_copy_q];
    end
  end

  assign access_done = (access_state_q == ACCESS_DONE)
                    || (access_operate && (access_refuse || access_write
                                        || (access_op == TABLE_OP_NONE)));
  assign access_refused = access_operate && access_refuse;

  // ---------------------------------------------------------------------------
  // RAM ports, clear first, then the weight path, the copy-back and APB
  // ---------------------------------------------------------------------------
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    logic           map_enable;
    logic           map_write;
    map_address_t   map_address;
    map_entry_t     map_write_data;
    logic           model_enable;
    logic           model_write;
    model_address_t model_address;
    model_entry_t   model_write_data;
    logic           access_here;

    assign access_here = access_issue && (access_copy == 1'(copy));

    always_comb begin
      map_enable     = 1'b0;
      map_write      = 1'b0;
      map_address    = lookup_index[MAP_ADDRESS_BITS-1:0];
      map_write_data = '0;
      if (!cleared_q) begin
        map_enable  = 1'b1;
        map_write   = 1'b1;
        map_address = clear_index_q[MAP_ADDRESS_BITS-1:0];
      end else if (map_weight_use[copy]) begin
        map_enable = 1'b1;
      end else if (map_copy_read && (active == 1'(copy))) begin
        map_enable  = 1'b1;
        map_address = map_copy_read_index;
      end else if (map_copy_write && (active != 1'(copy))) begin
        map_enable     = 1'b1;
        map_write      = 1'b1;
        map_address    = map_copy_write_index;
        map_write_data = map_data[!copy];
      end else if (access_here && !access_model) begin
        map_enable     = 1'b1;
        map_write      = access_write;
        map_address    = access_index[MAP_ADDRESS_BITS-1:0];
        map_write_data = access_write_map;
      end
    end

    always_comb begin
      model_enable     = 1'b0;
      model_write      = 1'b0;
      model_address    = model_antenna[MODEL_ADDRESS_BITS-1:0];
      model_write_data = '0;
      if (!cleared_q) begin
        model_enable  = clear_model;
        model_write   = 1'b1;
        model_address = clear_index_q[MODEL_ADDRESS_BITS-1:0];
      end else if (model_weight_use[copy]) begin
        model_enable = 1'b1;
      end else if (model_copy_read && (active == 1'(copy))) begin
        model_enable  = 1'b1;
        model_address = model_copy_read_index;
      end else if (model_copy_write && (active != 1'(copy))) begin
        model_enable     = 1'b1;
        model_write      = 1'b1;
        model_address    = model_copy_write_index;
        model_write_data = model_data[!copy];
      end else if (access_here && access_model) begin
        model_enable     = 1'b1;
        model_write      = access_write;
        model_address    = access_index[MODEL_ADDRESS_BITS-1:0];
        model_write_data = access_write_model;
      end
    end

    cpr_ram_sp #(
        .WIDTH(MAP_ENTRY_BITS),
        .DEPTH(MAP_DEPTH)
    ) u_map (
        .clk       (clk),
        .enable    (map_enable),
        .write     (map_write),
        .address   (map_address),
        .write_data(map_write_data),
        .read_data (map_data[copy])
    );

    cpr_ram_sp #(
        .WIDTH      (MODEL_ENTRY_BITS),
        .DEPTH      (MODEL_DEPTH),
        .MACRO_DEPTH(ANTENNAS)
    ) u_model (
        .clk       (clk),
        .enable    (model_enable),
        .write     (model_write),
        .address   (model_address),
        .write_data(model_write_data),
        .read_data (model_data[copy])
    );
  end

  assign cleared = cleared_q;

endmodule
