// =============================================================================
// cpr_dd_sweep_tree.sv : bank adder tree and partial sums per trial
// =============================================================================

module cpr_dd_sweep_tree
  import cpr_dd_pkg::*;
#(
    parameter int BANKS      = 32,
    parameter int TRIALS     = 64,
    parameter int TRIAL_BITS = 6,
    parameter int SUM_BITS   = 24
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                    in_valid,
    input logic   [TRIAL_BITS-1:0] in_trial,
    input logic                    in_first,
    input logic                    in_last,
    input value_t [     BANKS-1:0] in_data,

    output logic                         sum_valid,
    output logic        [TRIAL_BITS-1:0] sum_trial,
    output logic signed [  SUM_BITS-1:0] sum
);

  localparam int LEVELS = $clog2(BANKS);
  localparam int NODE_BITS = VALUE_BITS + LEVELS;
  // A register after every second level and after the root
  localparam int LEVELS_PER_STAGE = 2;

  typedef logic signed [NODE_BITS-1:0] node_t;

  typedef struct packed {
    logic                  valid;
    logic [TRIAL_BITS-1:0] trial;
    logic                  first;
    logic                  last;
  } tag_t;

  if (BANKS != 2 ** LEVELS || BANKS < 2) begin : g_bad_banks
    $error("cpr_dd_sweep_tree: %0d banks is not a power of two", BANKS);
  end

  if (TRIALS < 2) begin : g_bad_trials
    $error("cpr_dd_sweep_tree: the early read of a partial sum needs two trials or more");
  end

  if (NODE_BITS > SUM_BITS) begin : g_bad_sum
    $error("cpr_dd_sweep_tree: a group sum of %0d bits exceeds the sum", NODE_BITS);
  end

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------
  function automatic bit registered(input int level);
    return (level % LEVELS_PER_STAGE == 0) || (level == LEVELS);
  endfunction

  function automatic int stages_through(input int level);
    int count;
    count = 0;
    for (int step = 1; step <= level; step++) begin
      if (registered(step)) count++;
    end
    return count;
  endfunction

  localparam int STAGES = stages_through(LEVELS);

  // Level l holds BANKS >> l nodes. Entries past a level's last node are
  // unused.
  /* verilator lint_off UNUSEDSIGNAL */
  node_t node[LEVELS+1] [BANKS]  /* verilator split_var */;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_t  tag [STAGES+1];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_input
    assign node[0][bank] = node_t'(signed'(in_data[bank]));
  end

  assign tag[0] = '{valid: in_valid, trial: in_trial, first: in_first, last: in_last};

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_tag
    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        tag[stage] <= '0;
      end else begin
        tag[stage] <= tag[stage-1];
      end
    end
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int NODES = BANKS >> level;
    localparam int STAGE = stages_through(level - 1);

    for (genvar index = 0; index < BANKS; index++) begin : g_node
      if (index < NODES) begin : g_add
        node_t total;

        assign total = node[level-1][2*index] + node[level-1][2*index+1];

        if (registered(level)) begin : g_stage
          always_ff @(posedge clk) begin
            if (tag[STAGE].valid) begin
              node[level][index] <= total;
            end
          end
        end else begin : g_wire
          assign node[level][index] = total;
        end
      end else begin : g_unused
        assign node[level][index] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Partial sums
  // ---------------------------------------------------------------------------
  // The base is read one stage before the root, to keep the read out of the
  // add. A trial comes round again no sooner than TRIALS cycles later, and
  // TRIALS is at least 2, so the read always finds the previous group's write.
  logic signed [  SUM_BITS-1:0] partial_q         [TRIALS];
  logic signed [  SUM_BITS-1:0] base_q;
  logic signed [  SUM_BITS-1:0] total;
  logic                         before_root_valid;
  logic                         before_root_first;
  logic        [TRIAL_BITS-1:0] before_root_trial;
  logic                         root_valid;
  logic                         root_last;
  logic        [TRIAL_BITS-1:0] root_trial;

  assign before_root_valid = tag[STAGES-1].valid;
  assign before_root_first = tag[STAGES-1].first;
  assign before_root_trial = tag[STAGES-1].trial;
  assign root_valid        = tag[STAGES].valid;
  assign root_last         = tag[STAGES].last;
  assign root_trial        = tag[STAGES].trial;

  always_ff @(posedge clk) begin
    if (before_root_valid) begin
      base_q <= before_root_first ? '0 : partial_q[before_root_trial];
    end
  end

  assign total = base_q + SUM_BITS'(node[LEVELS][0]);

  always_ff @(posedge clk) begin
    if (root_valid && !root_last) begin
      partial_q[root_trial] <= total;
    end
  end

  assign sum_valid = root_valid && root_last;
  assign sum_trial = root_trial;
  assign sum       = total;

endmodule
