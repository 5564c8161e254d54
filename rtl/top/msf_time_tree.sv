// Time base tree

module msf_time_tree
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_64,
    // One leaf per unit instance that takes the time base
    localparam int unsigned LEAVES = 2 * CFG.n * CFG.k + CFG.m * CFG.k + 2 * CFG.k + 1,
    localparam int unsigned FANOUT = 8,
    localparam int unsigned GROUPS = (LEAVES + FANOUT - 1) / FANOUT
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  tb_t               tb_i,
    output tb_t  [GROUPS-1:0] tb_o
);

  // Levels from the root down to the last one above the leaves
  function automatic int unsigned tree_depth();
    int unsigned depth;
    int unsigned span;
    depth = 1;
    span  = FANOUT;
    while (span < LEAVES) begin
      span *= FANOUT;
      depth++;
    end
    return depth;
  endfunction

  localparam int unsigned DEPTH = tree_depth();

  function automatic int unsigned level_size(input int unsigned level);
    int unsigned span;
    span = 1;
    for (int unsigned below = level; below < DEPTH; below++) span *= FANOUT;
    return (LEAVES + span - 1) / span;
  endfunction

  function automatic int unsigned level_start(input int unsigned level);
    int unsigned start;
    start = 0;
    for (int unsigned above = 0; above < level; above++) start += level_size(above);
    return start;
  endfunction

  function automatic int unsigned level_of(input int unsigned node);
    int unsigned level;
    level = 0;
    while (node >= level_start(level + 1)) level++;
    return level;
  endfunction

  function automatic int unsigned parent_of(input int unsigned node);
    int unsigned level;
    level = level_of(node);
    return level_start(level - 1) + (node - level_start(level)) / FANOUT;
  endfunction

  // Value of the counter a given number of cycles after reset
  function automatic tb_t tb_at(input int unsigned cycle);
    tb_t tb;
    tb.slot = SLOT_W_MAX'(cycle / 2);
    tb.ph   = cycle[0];
    return tb;
  endfunction

  localparam int unsigned NODES = level_start(DEPTH);
  localparam int unsigned LAST = level_start(DEPTH - 1);

  // Root lead over the slot counter, one cycle more than the levels below
  localparam tb_t ROOT_STEP = tb_at(DEPTH + 1);

  tb_t root_q;
  tb_t root_next;
  tb_t node_tb[NODES];

  // Load the root from the slot counter
  // The root runs DEPTH cycles ahead of the leaves, and every level below it
  // resets to the value it must pass on, so the leaves show the count of the
  // first cycle after reset in that cycle. The root never advances from its
  // own value, so a late release or an upset lasts one cycle.
  assign root_next = tb_t'(tb_i + ROOT_STEP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q <= tb_at(DEPTH);
    end else begin
      root_q <= root_next;
    end
  end

  assign node_tb[0] = root_q;

  // Copy each level from the one above
  // Every register is an instance of its own, so that synthesis does not
  // merge the registers of a level, which share their input, into one.
  for (genvar node = 1; node < NODES; node++) begin : g_node
    msf_time_base #(
        .RESET(tb_at(DEPTH - level_of(node)))
    ) u_node (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .tb_i  (node_tb[parent_of(node)]),
        .tb_o  (node_tb[node])
    );
  end

  // Drive the groups of leaves from the last level
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    assign tb_o[group] = node_tb[LAST+group];
  end

`ifndef SYNTHESIS
  // Elaboration checks
  initial begin
    if (level_size(0) != 1 || level_size(DEPTH - 1) != GROUPS) begin
      $fatal(1, "msf_time_tree: the levels do not end in one root and GROUPS registers");
    end
  end
`endif

endmodule
