// =============================================================================
// cpr_remap.sv : remap table copies, station sequence and commits
// =============================================================================

module cpr_remap
  import cpr_pkg::*;
#(
    parameter int NUM_PORTS   = 4,
    parameter int NUM_STREAMS = 64
) (
    input  logic               clk,
    input  logic               rst_n,
    input  config_t            cfg,
           cpr_lookup_if.remap lookup   [NUM_PORTS],
           cpr_early_if.remap  early,
           cpr_route_if.remap  route,
           cpr_table_if.remap  table_bus,
    output remap_events_t      events
);

  localparam int PORT_INDEX_BITS = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int STREAM_INDEX_BITS = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int RETIRE_HOLDOFF = 2;
  localparam int HOLDOFF_BITS = $clog2(RETIRE_HOLDOFF + 1);

  localparam logic [31:0] ENTRY_MASK = 32'hBF03_FFFF;
  localparam logic [PORT_BITS:0] PORT_LIMIT = (PORT_BITS + 1)'(NUM_PORTS);
  localparam logic [STREAM_BITS:0] STREAM_LIMIT = (STREAM_BITS + 1)'(NUM_STREAMS);

  typedef logic [PORT_INDEX_BITS-1:0] port_index_t;

  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_ARMING,
    COMMIT_ARMED,
    COMMIT_RETIRING,
    COMMIT_COPYING
  } commit_state_e;

  typedef enum logic [2:0] {
    ACCESS_IDLE,
    ACCESS_ISSUE,
    ACCESS_READ,
    ACCESS_CAPTURE,
    ACCESS_DONE
  } access_state_e;

  // ---------------------------------------------------------------------------
  // Lookup ports
  // ---------------------------------------------------------------------------
  logic           [NUM_PORTS-1:0] req_valid;
  logic           [NUM_PORTS-1:0] req_ready;
  seq_t                           req_seq      [NUM_PORTS];
  table_index_t                   req_index    [NUM_PORTS];
  logic           [NUM_PORTS-1:0] rsp_valid_q;
  lookup_result_e                 rsp_result_q;
  stream_t                        rsp_stream_q;
  port_t                          rsp_port_q;
  epoch_t                         rsp_epoch_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_lookup
    assign req_valid[port]         = lookup[port].req_valid;
    assign req_seq[port]           = lookup[port].req_seq;
    assign req_index[port]         = {lookup[port].req_source, lookup[port].req_group};
    assign lookup[port].req_ready  = req_ready[port];
    assign lookup[port].rsp_valid  = rsp_valid_q[port];
    assign lookup[port].rsp_result = rsp_result_q;
    assign lookup[port].rsp_stream = rsp_stream_q;
    assign lookup[port].rsp_port   = rsp_port_q;
    assign lookup[port].rsp_epoch  = rsp_epoch_q;
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  commit_state_e                    commit_state_q;
  access_state_e                    access_state_q;
  logic                             clearing_q;
  table_index_t                     clear_index_q;
  logic                             role_q;
  logic                             armed_q;
  seq_t                             boundary_q;
  seq_t                             commit_boundary_q;
  epoch_t                           epoch_q;
  logic          [HOLDOFF_BITS-1:0] holdoff_q;
  logic                             g_valid;
  seq_t                             g;
  route_t                           active_record_q   [NUM_STREAMS];
  route_t                           shadow_record_q   [NUM_STREAMS];
  logic          [ NUM_STREAMS-1:0] active_attached;

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      active_attached[stream] = active_record_q[stream].attached;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup arbitration
  // ---------------------------------------------------------------------------
  port_index_t                 round_robin_q;
  port_index_t                 grant_port;
  logic                        grant_found;
  logic                        lookup_open;
  logic                        grant_fire;
  logic                        access_read_issue;

  logic        [NUM_PORTS-1:0] rotated_valid;

  // Rotation by the round-robin pointer, so every select index is a constant
  assign rotated_valid = NUM_PORTS'({req_valid, req_valid} >> round_robin_q);

  always_comb begin
    int candidate;
    grant_found = 1'b0;
    grant_port  = '0;
    for (int offset = 0; offset < NUM_PORTS; offset++) begin
      candidate = int'(round_robin_q) + offset;
      if (candidate >= NUM_PORTS) begin
        candidate = candidate - NUM_PORTS;
      end
      if (!grant_found && rotated_valid[offset]) begin
        grant_found = 1'b1;
        grant_port  = port_index_t'(candidate);
      end
    end
  end

  // Arm and retire need an empty lookup pipeline, so new lookups wait
  assign lookup_open = rst_n
                    && (commit_state_q != COMMIT_ARMING)
                    && (commit_state_q != COMMIT_RETIRING)
                    && !access_read_issue;
  assign grant_fire = lookup_open && grant_found;

  always_comb begin
    req_ready = '0;
    if (grant_fire) begin
      req_ready[grant_port] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_robin_q <= '0;
    end else if (grant_fire) begin
      round_robin_q <= (int'(grant_port) == NUM_PORTS - 1) ? '0 : grant_port + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Table copies
  // ---------------------------------------------------------------------------
  // Copies are physical RAMs 0 and 1. role_q names the active one.
  logic                ram_enable        [2];
  logic                ram_write         [2];
  table_index_t        ram_address       [2];
  logic         [31:0] ram_write_data    [2];
  logic         [31:0] ram_read_data     [2];
  logic         [31:0] ram_data_q        [2];
  logic                ram_read_q        [2];

  logic                active_read;
  table_index_t        active_address;
  logic                shadow_read;
  logic                shadow_write;
  table_index_t        shadow_address;
  logic         [31:0] shadow_write_data;

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    logic is_active;

    assign is_active = (role_q == 1'(copy));

    always_comb begin
      if (clearing_q) begin
        ram_enable[copy]     = 1'b1;
        ram_write[copy]      = 1'b1;
        ram_address[copy]    = clear_index_q;
        ram_write_data[copy] = '0;
      end else if (is_active) begin
        ram_enable[copy]     = active_read;
        ram_write[copy]      = 1'b0;
        ram_address[copy]    = active_address;
        ram_write_data[copy] = '0;
      end else begin
        ram_enable[copy]     = shadow_read || shadow_write;
        ram_write[copy]      = shadow_write;
        ram_address[copy]    = shadow_address;
        ram_write_data[copy] = shadow_write_data;
      end
    end

    cpr_ram_sp #(
        .WIDTH(32),
        .DEPTH(TABLE_ENTRIES)
    ) u_table (
        .clk       (clk),
        .enable    (ram_enable[copy]),
        .write     (ram_write[copy]),
        .address   (ram_address[copy]),
        .write_data(ram_write_data[copy]),
        .read_data (ram_read_data[copy])
    );

    // Output register, loaded only after a read of this copy
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ram_read_q[copy] <= 1'b0;
      end else begin
        ram_read_q[copy] <= ram_enable[copy] && !ram_write[copy];
      end
    end

    always_ff @(posedge clk) begin
      if (ram_read_q[copy]) begin
        ram_data_q[copy] <= ram_read_data[copy];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table clear
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing_q    <= 1'b1;
      clear_index_q <= '0;
    end else if (clearing_q) begin
      clear_index_q <= clear_index_q + 1'b1;
      if (clear_index_q == table_index_t'(TABLE_ENTRIES - 1)) begin
        clearing_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup pipeline
  // ---------------------------------------------------------------------------
  // Stage 1 holds the RAM read, stage 2 decides on the registered RAM output.
  logic         stage1_valid_q;
  port_index_t  stage1_port_q;
  seq_t         stage1_seq_q;
  logic         stage1_blank_q;
  logic         stage2_valid_q;
  port_index_t  stage2_port_q;
  seq_t         stage2_seq_q;
  logic         stage2_blank_q;
  logic         stage2_copy_q;
  epoch_t       stage2_epoch_q;
  logic         stage1_shadow;
  table_entry_t entry;
  logic         entry_routed;

  assign stage1_shadow = armed_q && !seq_before(stage1_seq_q, boundary_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= grant_fire;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_fire) begin
      stage1_port_q  <= grant_port;
      stage1_seq_q   <= req_seq[grant_port];
      stage1_blank_q <= clearing_q;
    end
    if (stage1_valid_q) begin
      stage2_port_q  <= stage1_port_q;
      stage2_seq_q   <= stage1_seq_q;
      stage2_blank_q <= stage1_blank_q;
      stage2_copy_q  <= role_q ^ stage1_shadow;
      stage2_epoch_q <= epoch_q + epoch_t'(stage1_shadow);
    end
  end

  assign entry        = table_entry_t'(ram_data_q[stage2_copy_q]);
  assign entry_routed = entry.valid && !stage2_blank_q;

  // Only the jump limit is read here, and the lookup needs no destination
  logic unused_inputs;
  assign unused_inputs = ^{cfg, entry.dest, entry.reserved_30, entry.reserved_23_18};

  // ---------------------------------------------------------------------------
  // Station sequence
  // ---------------------------------------------------------------------------
  logic arm;
  logic rebase;
  logic seq_error;

  cpr_remap_station u_station (
      .clk         (clk),
      .rst_n       (rst_n),
      .jump_limit  (cfg.jump_limit),
      .header_valid(stage2_valid_q),
      .header_seq  (stage2_seq_q),
      .rebase      (arm && rebase),
      .rebase_seq  (commit_boundary_q - 1'b1),
      .g_valid     (g_valid),
      .g           (g),
      .seq_error   (seq_error)
  );

  // ---------------------------------------------------------------------------
  // Early check and response
  // ---------------------------------------------------------------------------
  assign early.query_valid = stage2_valid_q && entry_routed && !seq_error;
  assign early.query_stream = entry.stream;
  assign early.query_seq = stage2_seq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (stage2_valid_q) begin
        rsp_valid_q[stage2_port_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_valid_q) begin
      rsp_stream_q <= entry_routed ? entry.stream : '0;
      rsp_port_q   <= entry_routed ? entry.port : '0;
      rsp_epoch_q  <= stage2_epoch_q;
      if (!entry_routed) begin
        rsp_result_q <= LOOKUP_UNROUTED;
      end else if (seq_error) begin
        rsp_result_q <= LOOKUP_SEQ_ERROR;
      end else if (early.late) begin
        rsp_result_q <= LOOKUP_LATE;
      end else if (early.duplicate) begin
        rsp_result_q <= LOOKUP_DUPLICATE;
      end else begin
        rsp_result_q <= LOOKUP_ROUTED;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------
  logic                                 access_write_q;
  logic                                 access_active_q;
  table_index_t                         access_index_q;
  table_entry_t                         access_entry_q;
  logic                                 access_copy_q;
  logic                                 access_error_q;
  logic         [                 31:0] access_rdata_q;
  logic         [      NUM_STREAMS-1:0] old_hit;
  logic         [STREAM_INDEX_BITS-1:0] new_stream;
  logic                                 stream_in_range;
  logic                                 port_in_range;
  logic                                 duplicate_mapping;
  logic                                 write_refused;
  logic                                 write_accept;
  logic                                 read_copy;

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      old_hit[stream] = shadow_record_q[stream].attached
                     && ({shadow_record_q[stream].source, shadow_record_q[stream].group}
                         == access_index_q);
    end
  end

  assign new_stream = access_entry_q.stream[STREAM_INDEX_BITS-1:0];
  assign stream_in_range = {1'b0, access_entry_q.stream} < STREAM_LIMIT;
  assign port_in_range = {1'b0, access_entry_q.port} < PORT_LIMIT;
  assign duplicate_mapping = access_entry_q.valid
                          && stream_in_range
                          && shadow_record_q[new_stream].attached
                          && !old_hit[new_stream];
  assign write_refused     = access_active_q
                          || (commit_state_q != COMMIT_IDLE)
                          || (access_entry_q.valid && !stream_in_range)
                          || (access_entry_q.valid && !port_in_range)
                          || duplicate_mapping;
  assign write_accept = (access_state_q == ACCESS_ISSUE) && access_write_q && !write_refused;
  assign access_read_issue = (access_state_q == ACCESS_ISSUE) && !access_write_q;

  // The shadow reads as the active copy while the copy-back runs, because
  // the two are equal once it completes and table writes wait for that.
  assign read_copy = (access_active_q || (commit_state_q == COMMIT_COPYING)) ? role_q : !role_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_state_q <= ACCESS_IDLE;
      access_error_q <= 1'b0;
    end else begin
      case (access_state_q)
        ACCESS_IDLE: begin
          if (table_bus.access_valid && !clearing_q) begin
            access_state_q <= ACCESS_ISSUE;
          end
        end
        ACCESS_ISSUE: begin
          access_error_q <= access_write_q && write_refused;
          access_state_q <= access_write_q ? ACCESS_DONE : ACCESS_READ;
        end
        ACCESS_READ: begin
          access_state_q <= ACCESS_CAPTURE;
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
    if ((access_state_q == ACCESS_IDLE) && table_bus.access_valid) begin
      access_write_q  <= table_bus.access_write;
      access_active_q <= table_bus.access_active;
      access_index_q  <= table_bus.access_index;
      access_entry_q  <= table_entry_t'(table_bus.access_wdata & ENTRY_MASK);
    end
    if (access_read_issue) begin
      access_copy_q <= read_copy;
    end
    if (access_state_q == ACCESS_CAPTURE) begin
      access_rdata_q <= ram_data_q[access_copy_q];
    end
  end

  assign table_bus.access_done  = (access_state_q == ACCESS_DONE);
  assign table_bus.access_error = access_error_q;
  assign table_bus.access_rdata = access_rdata_q;

  // ---------------------------------------------------------------------------
  // Dirty entries and copy-back
  // ---------------------------------------------------------------------------
  logic         copy_pick_valid;
  table_index_t copy_pick_index;
  logic         any_dirty;
  logic         copy_issue;
  logic         copy_read_q;
  table_index_t copy_read_index_q;
  logic         copy_write_q;
  table_index_t copy_write_index_q;
  logic         copy_done;

  // A copy read takes the active RAM only when no lookup or APB read does
  assign copy_issue = (commit_state_q == COMMIT_COPYING)
                   && copy_pick_valid
                   && !grant_fire
                   && !access_read_issue;

  cpr_remap_dirty u_dirty (
      .clk       (clk),
      .rst_n     (rst_n),
      .set_valid (write_accept),
      .set_index (access_index_q),
      .take_valid(copy_issue),
      .pick_valid(copy_pick_valid),
      .pick_index(copy_pick_index),
      .any_dirty (any_dirty)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_read_q  <= 1'b0;
      copy_write_q <= 1'b0;
    end else begin
      copy_read_q  <= copy_issue;
      copy_write_q <= copy_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_issue) begin
      copy_read_index_q <= copy_pick_index;
    end
    if (copy_read_q) begin
      copy_write_index_q <= copy_read_index_q;
    end
  end

  assign copy_done = (commit_state_q == COMMIT_COPYING)
                  && !any_dirty
                  && !copy_read_q
                  && !copy_write_q;

  // ---------------------------------------------------------------------------
  // RAM port selection
  // ---------------------------------------------------------------------------
  always_comb begin
    active_read       = 1'b0;
    active_address    = '0;
    shadow_read       = 1'b0;
    shadow_write      = 1'b0;
    shadow_address    = '0;
    shadow_write_data = '0;

    if (access_read_issue) begin
      if (read_copy == role_q) begin
        active_read    = 1'b1;
        active_address = access_index_q;
      end else begin
        shadow_read    = 1'b1;
        shadow_address = access_index_q;
      end
    end else if (grant_fire && !clearing_q) begin
      active_read    = 1'b1;
      active_address = req_index[grant_port];
      shadow_read    = armed_q;
      shadow_address = req_index[grant_port];
    end else if (copy_issue) begin
      active_read    = 1'b1;
      active_address = copy_pick_index;
    end

    // Shadow writes never meet a shadow read: table writes are refused while
    // armed, and the copy-back runs unarmed with shadow reads redirected.
    if (write_accept) begin
      shadow_write      = 1'b1;
      shadow_address    = access_index_q;
      shadow_write_data = 32'(access_entry_q);
    end else if (copy_write_q) begin
      shadow_write      = 1'b1;
      shadow_address    = copy_write_index_q;
      shadow_write_data = ram_data_q[role_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Route records
  // ---------------------------------------------------------------------------
  logic retire_swap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        active_record_q[stream] <= '0;
        shadow_record_q[stream] <= '0;
      end
    end else begin
      if (retire_swap) begin
        active_record_q <= shadow_record_q;
      end
      if (write_accept) begin
        for (int stream = 0; stream < NUM_STREAMS; stream++) begin
          if (old_hit[stream]) begin
            shadow_record_q[stream].attached <= 1'b0;
          end
        end
        if (access_entry_q.valid) begin
          shadow_record_q[new_stream] <= '{
              attached: 1'b1,
              source: access_index_q[TABLE_INDEX_BITS-1:GROUP_BITS],
              group: access_index_q[GROUP_BITS-1:0],
              port: access_entry_q.port,
              dest: access_entry_q.dest
          };
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  logic pipeline_empty;
  logic late_commit;
  logic commit_request;
  logic commit_refuse;
  logic arm_pulse_q;
  logic retire_pulse_q;
  logic rebase_pulse_q;
  logic commit_accepted_q;
  logic commit_refused_q;
  logic commit_done_q;
  logic late_commit_q;

  assign pipeline_empty = !stage1_valid_q && !stage2_valid_q;
  assign commit_request = table_bus.commit_valid;
  assign commit_refuse  = commit_request && (clearing_q || (commit_state_q != COMMIT_IDLE));
  assign arm            = (commit_state_q == COMMIT_ARMING) && pipeline_empty;
  assign rebase         = !(|active_attached) || !g_valid;
  assign late_commit    = arm && !rebase && (seq_diff(commit_boundary_q, g) <= 0);
  assign retire_swap    = (commit_state_q == COMMIT_RETIRING) && pipeline_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_state_q <= COMMIT_IDLE;
      armed_q        <= 1'b0;
      role_q         <= 1'b0;
      boundary_q     <= '0;
      epoch_q        <= '0;
      holdoff_q      <= '0;
    end else begin
      case (commit_state_q)
        COMMIT_IDLE: begin
          if (commit_request && !commit_refuse) begin
            commit_state_q <= COMMIT_ARMING;
          end
        end
        COMMIT_ARMING: begin
          if (arm) begin
            commit_state_q <= COMMIT_ARMED;
            armed_q        <= 1'b1;
            holdoff_q      <= HOLDOFF_BITS'(RETIRE_HOLDOFF);
            if (late_commit) begin
              boundary_q <= g + 1'b1;
            end else begin
              boundary_q <= commit_boundary_q;
            end
          end
        end
        COMMIT_ARMED: begin
          if (holdoff_q != '0) begin
            holdoff_q <= holdoff_q - 1'b1;
          end else if (route.retire_ready) begin
            commit_state_q <= COMMIT_RETIRING;
          end
        end
        COMMIT_RETIRING: begin
          if (retire_swap) begin
            commit_state_q <= any_dirty ? COMMIT_COPYING : COMMIT_IDLE;
            armed_q        <= 1'b0;
            role_q         <= !role_q;
            epoch_q        <= epoch_q + 1'b1;
          end
        end
        default: begin
          if (copy_done) begin
            commit_state_q <= COMMIT_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((commit_state_q == COMMIT_IDLE) && commit_request) begin
      commit_boundary_q <= table_bus.commit_boundary;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_pulse_q       <= 1'b0;
      retire_pulse_q    <= 1'b0;
      rebase_pulse_q    <= 1'b0;
      commit_accepted_q <= 1'b0;
      commit_refused_q  <= 1'b0;
      commit_done_q     <= 1'b0;
      late_commit_q     <= 1'b0;
    end else begin
      arm_pulse_q       <= arm;
      retire_pulse_q    <= retire_swap;
      rebase_pulse_q    <= arm && rebase;
      commit_accepted_q <= arm;
      commit_refused_q  <= commit_refuse;
      commit_done_q     <= (retire_swap && !any_dirty) || copy_done;
      late_commit_q     <= late_commit;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_route
    assign route.active_route[stream] = active_record_q[stream];
    assign route.shadow_route[stream] = shadow_record_q[stream];
  end

  assign route.armed               = armed_q;
  assign route.boundary            = boundary_q;
  assign route.epoch               = epoch_q;
  assign route.arm_pulse           = arm_pulse_q;
  assign route.retire_pulse        = retire_pulse_q;
  assign route.g_valid             = g_valid;
  assign route.g                   = g;
  assign route.rebase_pulse        = rebase_pulse_q;

  assign table_bus.commit_accepted = commit_accepted_q;
  assign table_bus.commit_refused  = commit_refused_q;
  assign table_bus.armed           = (commit_state_q == COMMIT_ARMED);
  assign table_bus.retiring        = (commit_state_q == COMMIT_RETIRING);
  assign table_bus.copying         = (commit_state_q == COMMIT_COPYING);
  assign table_bus.clearing        = clearing_q;
  assign table_bus.any_attached    = |active_attached;
  assign table_bus.g_valid         = g_valid;
  assign table_bus.g               = g;
  assign table_bus.boundary        = boundary_q;
  assign table_bus.epoch           = epoch_q;

  assign events.commit_done        = commit_done_q;
  assign events.late_commit        = late_commit_q;

endmodule
