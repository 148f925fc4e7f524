// =============================================================================
// cpr_buffer_pick.sv : lowest set bit of a slot vector
// =============================================================================

// The search is split into groups of 16 so that the 256-slot build stays two
// short priority chains deep.
module cpr_buffer_pick #(
    parameter int WIDTH = 256
) (
    input  logic [        WIDTH-1:0] request,
    output logic                     found,
    output logic [$clog2(WIDTH)-1:0] index
);

  localparam int INDEX_BITS = $clog2(WIDTH);
  localparam int GROUP = (WIDTH >= 16) ? 16 : WIDTH;
  localparam int GROUPS = WIDTH / GROUP;
  localparam int MEMBER_BITS = $clog2(GROUP);
  localparam int GROUP_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  logic [     GROUPS-1:0] group_any;
  logic [ GROUP_BITS-1:0] group_index;
  logic [      GROUP-1:0] members;
  logic [MEMBER_BITS-1:0] member_index;

  // ---------------------------------------------------------------------------
  // Group level
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |request[group*GROUP+:GROUP];
    end

    group_index = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        group_index = GROUP_BITS'(group);
      end
    end
  end

  assign found = |group_any;

  // ---------------------------------------------------------------------------
  // Member level
  // ---------------------------------------------------------------------------
  always_comb begin
    members      = request[32'(group_index)*GROUP+:GROUP];
    member_index = '0;
    for (int member = GROUP - 1; member >= 0; member--) begin
      if (members[member]) begin
        member_index = MEMBER_BITS'(member);
      end
    end
  end

  assign index = INDEX_BITS'(32'(group_index) * GROUP + 32'(member_index));

endmodule
