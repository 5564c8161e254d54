// Slot allocator port decision

module msf_alloc_port
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG       = CFG_64,
    parameter  type         cnt_rpt_t = msf_pkg::cnt_rpt_t,
    parameter  type         grant_t   = msf_pkg::grant_t,
    parameter  int unsigned IM        = 0,
    parameter  int unsigned AGE_TICK  = 16,
    localparam int unsigned OCC_W     = $clog2(CFG.vomq_depth + 1)
) (
    input  logic                            clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                            ph_i,
    input  logic                            age_next_i,
    input  logic     [      2:0][      7:0] weight_i,
    input  cnt_rpt_t                        cnt_i,
    input  logic     [CFG.k-1:0][OCC_W-1:0] occ_i,
    output logic     [CFG.k-1:0]            win_o,
    output grant_t                          grant_o
);

  localparam int unsigned K = CFG.k;
  localparam int unsigned LONE_Q_MAX = 1;
  localparam int unsigned FALLBACK_FLOWS = 3;
  localparam int unsigned FLOW_SUM_W = $clog2(3 * K * NUM_CLS + 1);
  localparam int unsigned WEIGHTED = (NUM_CLS - 1) * K;

  // A pair is aged after AGE_STEPS ticks of waiting, so within AGE_SLOTS
  // decisions, and its grant bounds follow from that
  localparam int unsigned AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_STEPS = '1;
  localparam int unsigned AGE_SLOTS = AGE_TICK * ((1 << AGE_W) - 1);
  localparam int unsigned STRICT_BOUND = AGE_SLOTS + K - 1;
  localparam int unsigned WEIGHTED_BOUND = AGE_SLOTS + WEIGHTED - 1;

  typedef logic [CLS_W-1:0] cls_t;

  // OM pairs whose VOMQ of this IM serves a cell sooner, by the VOMQ wait
  typedef logic [K-1:0][K-1:0] om_pairs_t;

  function automatic om_pairs_t sooner_table();
    om_pairs_t tab;
    for (int unsigned j = 0; j < K; j++) begin
      for (int unsigned l = 0; l < K; l++) tab[j][l] = vomq_wait(IM, j, K) < vomq_wait(IM, l, K);
    end
    return tab;
  endfunction

  localparam om_pairs_t SOONER = sooner_table();

  typedef struct packed {
    logic             vld;
    logic [MOD_W-1:0] om;
    cls_t             cls;
    logic [1:0]       depth;  // q of the grant, saturating at 3
  } recent_t;

  // Report of a pair less the grants in flight, evaluated a slot ahead
  typedef struct packed {
    logic ready;     // a released cell and flow left
    logic second;    // a second released flow left
    logic step_one;  // a held flow admissible at one cell
    logic step_two;  // a held flow admissible at two cells
  } pair_t;

  function automatic logic [1:0] depth_of(input logic [OCC_W-1:0] q);
    return (q > OCC_W'(3)) ? 2'd3 : q[1:0];
  endfunction

  pair_t [NUM_CLS-1:0][K-1:0] pair_q;
  pair_t [NUM_CLS-1:0][K-1:0] pair_d;
  logic many_flows_q;
  recent_t recent_q;
  cls_t wrr_cls_q;
  logic [7:0] wrr_used_q;
  logic [K-1:0] win_q;
  cls_t cls_q;
  logic vld_q;
  logic [NUM_CLS-1:0][K-1:0][AGE_W-1:0] age_q;
  logic age_tick_q;
  logic [K-1:0] strict_pick_q;
  logic [WEIGHTED-1:0] weighted_pick_q;

  logic [NUM_CLS-1:0][K-1:0] ready;
  logic [K-1:0] room;
  logic [NUM_CLS-1:0][K-1:0] strict;
  logic [NUM_CLS-1:0][K-1:0] held;
  logic [K-1:0] step_room;
  logic [NUM_CLS-1:0][K-1:0] fallback;
  logic [NUM_CLS-1:0][K-1:0] normal;
  logic strict_hit;
  logic weighted_hit;
  logic [NUM_CLS-1:0][K-1:0] feasible;
  logic [NUM_CLS-1:0] any_cls;
  logic [K-1:0][K-1:0] beats;
  logic [K-1:0] cand;
  logic [K-1:0] win;
  cls_t cls;
  logic vld;
  logic [MOD_W-1:0] om;
  logic [OCC_W-1:0] q_occ;

  // Find a port whose report shows cells for one OM alone
  logic [K-1:0] om_cells;
  logic one_om;

  always_comb begin
    for (int j = 0; j < K; j++) begin
      om_cells[j] = 1'b0;
      for (int c = 0; c < NUM_CLS; c++) begin
        om_cells[j] = om_cells[j] || cnt_i[j][c].cells != '0 || cnt_i[j][c].step_cells != '0;
      end
    end
    one_om = om_cells != '0 && (om_cells & (om_cells - K'(1))) == '0;
  end

  // Take the next slot's report less the grants that will then be in
  // flight: the decision of this slot and the one before it. Evaluating the
  // counts here keeps them out of the occupancy path and stores four bits
  // per pair in place of the ten-bit report.
  //
  // The report does not show the hold of a grant in flight yet. At a port
  // with one OM, admit the flow of the pair's latest grant at q of 1 or 2
  // again from that q, as its key allows. The port checks the key at the
  // pick.
  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      for (int j = 0; j < K; j++) begin
        logic [1:0] cells_used;
        logic [1:0] flows_used;
        logic [1:0] last_depth;
        logic [2:0] cells_all;
        logic hit_now;
        logic hit_last;
        logic follow;
        hit_now = vld_q && cls_q == cls_t'(c) && win_q[j];
        hit_last = recent_q.vld && recent_q.om == MOD_W'(j) && recent_q.cls == cls_t'(c);
        cells_used = {1'b0, hit_now} + {1'b0, hit_last};
        flows_used = {1'b0, hit_now && q_occ != '0} + {1'b0, hit_last && recent_q.depth != '0};
        last_depth = hit_now ? depth_of(q_occ) : (hit_last ? recent_q.depth : 2'd0);
        cells_all = {1'b0, cnt_i[j][c].cells} + {1'b0, cnt_i[j][c].step_cells};
        follow = one_om && cells_all > {1'b0, cells_used};
        pair_d[c][j].ready = cnt_i[j][c].cells > cells_used && cnt_i[j][c].flows > flows_used;
        pair_d[c][j].second = cnt_i[j][c].flows > flows_used + 2'd1;
        pair_d[c][j].step_one = (cnt_i[j][c].step_cells > cells_used &&
                                 cnt_i[j][c].step_flows[1] > flows_used) ||
                                (follow && last_depth == 2'd1);
        pair_d[c][j].step_two = (cnt_i[j][c].step_cells > cells_used &&
                                 cnt_i[j][c].step_flows[HOLD_DEPTH] > flows_used) ||
                                (follow && (last_depth == 2'd1 || last_depth == 2'd2));
      end
    end
  end

  // Feasible pairs after the grants in flight. A VOMQ that holds cells is
  // used only by a pair with a second launchable flow, because its hold of
  // 1 + k q slots would otherwise stop the pair's only flow. When no pair
  // passes that rule, a lone flow may still enter a VOMQ of at most
  // LONE_Q_MAX cells, provided the port reports FALLBACK_FLOWS launchable
  // flows in all, so that other flows can use the slots of its short hold.
  // A held flow may also follow its last cell into a VOMQ of 1 to HOLD_DEPTH
  // cells, when the port counts it in the depth step of that occupancy.
  always_comb begin
    for (int j = 0; j < K; j++) begin
      room[j] = occ_i[j] < OCC_W'(CFG.vomq_depth);
      step_room[j] = occ_i[j] != '0 && occ_i[j] <= OCC_W'(HOLD_DEPTH);
    end
    for (int c = 0; c < NUM_CLS; c++) begin
      for (int j = 0; j < K; j++) begin
        ready[c][j] = pair_q[c][j].ready;
        held[c][j] = step_room[j] &&
                     (occ_i[j] == OCC_W'(1) ? pair_q[c][j].step_one : pair_q[c][j].step_two);
        strict[c][j] = (ready[c][j] && room[j] && (occ_i[j] == '0 || pair_q[c][j].second)) ||
                       held[c][j];
        fallback[c][j] = ready[c][j] && many_flows_q && occ_i[j] <= OCC_W'(LONE_Q_MAX);
      end
    end
    normal = (|strict) ? strict : fallback;
  end

  // Let a designated pair with room replace the pairs of its group. Only the
  // VOMQ limit holds it back, and the class pick still puts class 0 ahead of
  // a designated weighted pair.
  always_comb begin
    strict_hit = |(strict_pick_q & ready[0] & room);
    weighted_hit = |(weighted_pick_q & ready[NUM_CLS-1:1] &{(NUM_CLS - 1) {room}});
    feasible[0] = strict_hit ? strict_pick_q : normal[0];
    feasible[NUM_CLS-1:1] = weighted_hit ? weighted_pick_q : normal[NUM_CLS-1:1];
    for (int c = 0; c < NUM_CLS; c++) any_cls[c] = |feasible[c];
  end

  // Pick the class: 0 strict, then 1 to 3 from the weighted pointer
  always_comb begin
    cls_t first;
    cls_t second;
    cls_t third;
    first = wrr_cls_q;
    second = (first == cls_t'(3)) ? cls_t'(1) : first + cls_t'(1);
    third = (second == cls_t'(3)) ? cls_t'(1) : second + cls_t'(1);
    vld = |any_cls;
    if (any_cls[0]) begin
      cls = '0;
    end else if (any_cls[first]) begin
      cls = first;
    end else if (any_cls[second]) begin
      cls = second;
    end else begin
      cls = third;
    end
    cand = feasible[cls];
  end

  // Rank by occupancy, then by the VOMQ wait. The waits of one IM differ for
  // every OM, so the order is total and needs no pointer.
  always_comb begin
    beats = '0;
    for (int j = 0; j < K; j++) begin
      for (int l = j + 1; l < K; l++) begin
        logic less;
        logic equal;
        less = occ_i[j] < occ_i[l];
        equal = occ_i[j] == occ_i[l];
        beats[j][l] = less || (equal && SOONER[j][l]);
        beats[l][j] = !beats[j][l];
      end
    end
    for (int j = 0; j < K; j++) begin
      win[j] = cand[j];
      for (int l = 0; l < K; l++) begin
        if (l != j) win[j] = win[j] && (!cand[l] || beats[j][l]);
      end
    end
  end

  // Register the decision at the end of the first cycle
  // Every port keeps its own copy of the age tick, because one shared flop
  // would drive the age logic of all ports from the allocator's own level.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q      <= '0;
      cls_q      <= '0;
      vld_q      <= 1'b0;
      age_tick_q <= 1'b0;
    end else if (!ph_i) begin
      win_q      <= win;
      cls_q      <= cls;
      vld_q      <= vld;
      age_tick_q <= age_next_i;
    end
  end

  assign win_o = win_q;

  // Encode the grant
  always_comb begin
    om = '0;
    q_occ = '0;
    for (int j = 0; j < K; j++) begin
      om = om | ({MOD_W{win_q[j]}} & MOD_W'(j));
      q_occ = q_occ | ({OCC_W{win_q[j]}} & occ_i[j]);
    end
  end

  // Advance the weighted class pointer
  cls_t wrr_cls_d;
  logic [7:0] wrr_used_d;

  always_comb begin
    logic [7:0] weight;
    logic [8:0] used;
    wrr_cls_d = wrr_cls_q;
    wrr_used_d = wrr_used_q;
    weight = (cls_q == '0) ? 8'd1 : weight_i[cls_q-cls_t'(1)];
    if (weight == '0) weight = 8'd1;
    used = ((cls_q == wrr_cls_q) ? {1'b0, wrr_used_q} : 9'd0) + 9'd1;
    if (vld_q && cls_q != '0) begin
      if (used >= {1'b0, weight}) begin
        wrr_cls_d  = (cls_q == cls_t'(3)) ? cls_t'(1) : cls_q + cls_t'(1);
        wrr_used_d = '0;
      end else begin
        wrr_cls_d  = cls_q;
        wrr_used_d = used[7:0];
      end
    end
  end

  // Count the reported flows of the next slot
  logic [FLOW_SUM_W-1:0] flow_sum;

  always_comb begin
    flow_sum = '0;
    for (int j = 0; j < K; j++) begin
      for (int c = 0; c < NUM_CLS; c++) flow_sum = flow_sum + FLOW_SUM_W'(cnt_i[j][c].flows);
    end
  end

  // Age the waiting pairs
  logic [NUM_CLS-1:0][K-1:0] granted;
  logic [NUM_CLS-1:0][K-1:0][AGE_W-1:0] age_d;
  logic [NUM_CLS-1:0][K-1:0] aged;

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      for (int j = 0; j < K; j++) begin
        granted[c][j] = vld_q && cls_q == cls_t'(c) && win_q[j];
        age_d[c][j]   = age_q[c][j];
        if (!ready[c][j] || granted[c][j]) begin
          age_d[c][j] = '0;
        end else if (age_tick_q && age_q[c][j] != AGE_STEPS) begin
          age_d[c][j] = age_q[c][j] + AGE_W'(1);
        end
        aged[c][j] = age_d[c][j] == AGE_STEPS;
      end
    end
  end

  // Keep each designated pair while it stays aged, else take the next aged
  // pair of its group round-robin
  logic strict_keep;
  logic weighted_keep;
  logic [K-1:0] strict_next;
  logic [WEIGHTED-1:0] weighted_next;
  logic [$clog2(K)-1:0] unused_strict_idx;
  logic [$clog2(WEIGHTED)-1:0] unused_weighted_idx;
  logic unused_strict_any;
  logic unused_weighted_any;

  assign strict_keep   = |(strict_pick_q & aged[0]);
  assign weighted_keep = |(weighted_pick_q & aged[NUM_CLS-1:1]);

  msf_rr_arb #(
      .N(K)
  ) u_strict_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (aged[0]),
      .adv_i (ph_i && !strict_keep),
      .gnt_o (strict_next),
      .idx_o (unused_strict_idx),
      .vld_o (unused_strict_any)
  );

  msf_rr_arb #(
      .N(WEIGHTED)
  ) u_weighted_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (aged[NUM_CLS-1:1]),
      .adv_i (ph_i && !weighted_keep),
      .gnt_o (weighted_next),
      .idx_o (unused_weighted_idx),
      .vld_o (unused_weighted_any)
  );

  // Update the port state at the end of the slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
      many_flows_q <= 1'b0;
      recent_q <= '0;
      wrr_cls_q <= cls_t'(1);
      wrr_used_q <= '0;
      grant_o <= '0;
      age_q <= '0;
      strict_pick_q <= '0;
      weighted_pick_q <= '0;
    end else if (ph_i) begin
      pair_q       <= pair_d;
      many_flows_q <= flow_sum >= FLOW_SUM_W'(FALLBACK_FLOWS);
      recent_q     <= '{vld: vld_q, om: om, cls: cls_q, depth: depth_of(q_occ)};
      wrr_cls_q    <= wrr_cls_d;
      wrr_used_q   <= wrr_used_d;
      grant_o.vld  <= vld_q;
      grant_o.om   <= om;
      grant_o.cls  <= cls_q;
      grant_o.q    <= Q_W'(q_occ);
      age_q        <= age_d;
      if (!strict_keep) strict_pick_q <= strict_next;
      if (!weighted_keep) weighted_pick_q <= weighted_next;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (HOLD_DEPTH == 2)
    else $fatal(1, "msf_alloc_port: the held-flow rule reads two depth steps");
  end

  a_win_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(win_q));

  a_win_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vld_q == (|win_q));

  // Check q in the second cycle only, because the column registers move on
  // to the next slot while the winner register still holds this one
  a_win_below_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ph_i || !vld_q || q_occ < OCC_W'(CFG.vomq_depth));

  // A lone-flow fallback enters a VOMQ of at most LONE_Q_MAX cells
  logic [K-1:0] shallow;

  always_comb begin
    for (int j = 0; j < K; j++) shallow[j] = occ_i[j] <= OCC_W'(LONE_Q_MAX);
  end

  logic override;

  assign override = strict_hit || (weighted_hit && !(|normal[0]));

  a_fallback_shallow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ph_i || !vld || override || (|strict) || (many_flows_q && (|(win & shallow))));

  // A designated pair with room wins, a weighted one unless class 0 does
  a_strict_override :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ph_i || !strict_hit || (vld && cls == '0 && win == strict_pick_q));

  a_weighted_override :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ph_i || !weighted_hit || strict_hit || (vld && cls == '0) ||
      (vld && win == K'({weighted_pick_q, K'(0)} >> (int'(cls) * K))));

  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      strict_pick_q
  ) && $onehot0(
      weighted_pick_q
  ));

  // Count the decisions each ready pair waits. A decision is not counted
  // while the designated pair of the group is held by a full VOMQ, nor, for
  // a weighted pair, when the port is granted class 0.
  logic [NUM_CLS-1:0][K-1:0][7:0] wait_q;
  logic strict_skip;
  logic weighted_skip;

  assign strict_skip = |(strict_pick_q & ready[0] & ~room);
  assign weighted_skip = |(weighted_pick_q & ready[NUM_CLS-1:1] & ~{(NUM_CLS - 1) {room}}) ||
                          (vld_q && cls_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (ph_i) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        for (int j = 0; j < K; j++) begin
          if (!ready[c][j] || granted[c][j]) begin
            wait_q[c][j] <= '0;
          end else if (!((c == 0) ? strict_skip : weighted_skip) && wait_q[c][j] != '1) begin
            wait_q[c][j] <= wait_q[c][j] + 8'd1;
          end
        end
      end
    end
  end

  // Flag a count past its bound
  logic [NUM_CLS-1:0][K-1:0] over_bound;

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      for (int j = 0; j < K; j++) begin
        over_bound[c][j] = wait_q[c][j] > 8'((c == 0) ? STRICT_BOUND : WEIGHTED_BOUND);
      end
    end
  end

  a_strict_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) over_bound[0] == '0);

  a_weighted_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) over_bound[NUM_CLS-1:1] == '0);
`endif

endmodule
