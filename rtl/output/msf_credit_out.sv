// Credit issue for one output

module msf_credit_out
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG      = CFG_64,
    parameter  int unsigned BUDGET_W = 4,
    parameter  type         pace_t   = msf_pkg::eg_pace_t,
    localparam int unsigned P        = CFG.n * CFG.k,
    localparam int unsigned SRC_W    = $clog2(P),
    localparam int unsigned LANES    = CFG.n,
    localparam int unsigned OUT_W    = 9
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          ph_i,
    input  logic                                          run_i,
    input  logic [        7:0]                            cap_i,
    input  logic [        6:0]                            idle_limit_i,
    input  logic [        2:0][        7:0]               weight_i,
    input  logic [      P-1:0]                            park_en_i,
    input  logic [        3:0]                            freed_i,
    input  logic                                          stop_i,
    input  pace_t                                         pace_i,
    input  logic                                          fold_vld_i,
    input  logic [  MOD_W-1:0]                            fold_im_i,
    input  logic                                          topup_vld_i,
    input  logic [  MOD_W-1:0]                            topup_im_i,
    input  logic [  LANES-1:0][NUM_CLS-1:0][BUDGET_W-1:0] topup_i,
    input  logic [  MOD_W-1:0]                            hold_im_i,
    input  logic [  LANES-1:0]                            hold_clr_i,
    input  logic [  LANES-1:0][  OUT_W-1:0]               ret_i,
    output logic [NUM_CLS-1:0][      P-1:0][BUDGET_W-1:0] budget_o,
    output logic [      P-1:0]                            park_pend_o,
    output logic [      P-1:0]                            hold_o,
    output logic                                          grant_o,
    output logic [  CLS_W-1:0]                            grant_cls_o,
    output logic [  SRC_W-1:0]                            grant_src_o,
    output logic                                          park_o,
    output logic [  SRC_W-1:0]                            park_src_o,
    output logic                                          starved_o,
    output logic [        8:0]                            outstanding_o
);

  localparam int unsigned NumWrr = NUM_CLS - 1;
  localparam int unsigned OutW = OUT_W;
  localparam int unsigned SumW = CTR_W + 4;
  localparam int unsigned HoldCntW = $clog2(P + 1);
  localparam logic [BUDGET_W-1:0] BudgetMax = '1;
  localparam logic [1:0] TokenMax = 2'd2;

  logic [ NUM_CLS-1:0][    P-1:0][BUDGET_W-1:0] budget_q;
  logic [ NUM_CLS-1:0][    P-1:0][BUDGET_W-1:0] budget_next;
  logic [       P-1:0]                          hold_next;
  logic [       P-1:0]                          park_pend_next;
  logic [ NUM_CLS-1:0][    P-1:0]               pending;
  logic [       P-1:0]                          hold_q;
  logic [       P-1:0]                          park_pend_q;

  logic [ NUM_CLS-1:0]                          arb_vld;
  logic [ NUM_CLS-1:0][SRC_W-1:0]               arb_idx;
  logic [ NUM_CLS-1:0]                          arb_adv;
  logic [ NUM_CLS-1:0][    P-1:0]               arb_gnt_unused;
  logic [       P-1:0]                          park_gnt_unused;
  logic [ NUM_CLS-1:0]                          cls_any_q;
  logic [ NUM_CLS-1:0][SRC_W-1:0]               cls_idx_q;

  logic [   CLS_W-1:0]                          wrr_cls_q;
  logic [         7:0]                          wrr_used_q;
  logic [ NUM_CLS-1:0]                          keep_turn;
  logic                                         wrr_more;
  logic [   CLS_W-1:0]                          pick_cls;
  logic                                         pick_any;

  logic [    OutW-1:0]                          outstanding_q;
  logic                                         room;
  logic                                         issue_grant;
  logic                                         issue_park;
  logic [   SRC_W-1:0]                          grant_src;

  logic [       P-1:0]                          park_req;
  logic                                         park_vld;
  logic [   SRC_W-1:0]                          park_idx;
  logic [HoldCntW-1:0]                          hold_count;
  logic [HoldCntW-1:0]                          hold_count_q;
  logic [         6:0]                          idle_cap;
  logic                                         starved_q;

  logic         [1:0]                           token_q;
  logic                                         drained_q;
  logic                                         earn;

  logic [    SumW-1:0]                          ret_sum;
  logic [    SumW-1:0]                          out_rise;
  logic [    SumW-1:0]                          out_fall;

  // Flag sources with budget left
  for (genvar c = 0; c < NUM_CLS; c++) begin : g_pend
    for (genvar s = 0; s < P; s++) begin : g_src
      assign pending[c][s] = budget_q[c][s] != '0;
    end
  end

  // Pick a source per class in phase 0
  // Budgets change only at the end of phase 1, so the arbiters show the
  // same winner in both cycles and advance past the source granted.
  for (genvar c = 0; c < NUM_CLS; c++) begin : g_arb
    msf_rr_arb #(
        .N(P)
    ) u_arb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (pending[c]),
        .adv_i (arb_adv[c]),
        .gnt_o (arb_gnt_unused[c]),
        .idx_o (arb_idx[c]),
        .vld_o (arb_vld[c])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cls_any_q    <= '0;
      cls_idx_q    <= '0;
      hold_count_q <= '0;
    end else if (!ph_i) begin
      cls_any_q    <= arb_vld;
      cls_idx_q    <= arb_idx;
      hold_count_q <= hold_count;
    end
  end

  // Choose the class in phase 1
  // Class 0 is strict. The weighted classes keep the turn until they have
  // used their weight or run dry, then pass it to the next class with work.
  always_comb begin
    keep_turn = '0;
    for (int c = 1; c < NUM_CLS; c++) begin
      keep_turn[c] = wrr_used_q < ((weight_i[c-1] == '0) ? 8'd1 : weight_i[c-1]);
    end
    wrr_more = keep_turn[wrr_cls_q];
  end

  function automatic logic [CLS_W-1:0] next_wrr(input logic [CLS_W-1:0] cls);
    return (32'(cls) == NumWrr) ? CLS_W'(1) : cls + 1'b1;
  endfunction

  always_comb begin
    logic [CLS_W-1:0] second;
    logic [CLS_W-1:0] third;
    second   = next_wrr(wrr_cls_q);
    third    = next_wrr(second);
    pick_any = |cls_any_q;
    pick_cls = '0;
    if (cls_any_q[0]) begin
      pick_cls = '0;
    end else if (cls_any_q[wrr_cls_q] && wrr_more) begin
      pick_cls = wrr_cls_q;
    end else if (cls_any_q[second]) begin
      pick_cls = second;
    end else if (cls_any_q[third]) begin
      pick_cls = third;
    end else begin
      pick_cls = wrr_cls_q;
    end
  end

  // Earn pacing tokens from the egress
  // While the egress holds few cells a token comes every slot, so the output
  // runs unpaced. Otherwise a token comes only for a cell that left the port,
  // which keeps the cells between credit and egress constant, so credits
  // follow the egress rate without a loop to settle.
  always_comb begin
    earn = 32'(pace_i.level) <= EG_PACE_LOW || drained_q || pace_i.drain;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q   <= TokenMax;
      drained_q <= 1'b0;
    end else if (!ph_i) begin
      drained_q <= pace_i.drain;
    end else begin
      drained_q <= 1'b0;
      if (token_q - 2'(issue_grant || issue_park) + 2'(earn) > TokenMax) begin
        token_q <= TokenMax;
      end else begin
        token_q <= token_q - 2'(issue_grant || issue_park) + 2'(earn);
      end
    end
  end

  // Issue at most one credit per slot
  assign room = run_i && !stop_i && token_q != '0 && 32'(outstanding_q) < 32'(cap_i);
  assign issue_grant = ph_i && room && pick_any;
  assign grant_src = cls_idx_q[pick_cls];

  for (genvar c = 0; c < NUM_CLS; c++) begin : g_adv
    assign arb_adv[c] = issue_grant && pick_cls == CLS_W'(c);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrr_cls_q  <= CLS_W'(1);
      wrr_used_q <= '0;
    end else if (issue_grant && pick_cls != '0) begin
      if (pick_cls == wrr_cls_q && wrr_more) begin
        wrr_used_q <= wrr_used_q + 1'b1;
      end else begin
        wrr_cls_q  <= pick_cls;
        wrr_used_q <= 8'd1;
      end
    end
  end

  // Park idle credits when nothing waits
  assign park_req = ~hold_q & park_en_i;

  msf_rr_arb #(
      .N(P)
  ) u_park_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (park_req),
      .adv_i (issue_park),
      .gnt_o (park_gnt_unused),
      .idx_o (park_idx),
      .vld_o (park_vld)
  );

  always_comb begin
    hold_count = '0;
    for (int s = 0; s < P; s++) begin
      hold_count = hold_count + HoldCntW'(hold_q[s]);
    end
  end

  assign idle_cap   = (idle_limit_i < cap_i[7:1]) ? idle_limit_i : cap_i[7:1];
  assign issue_park = ph_i && room && !pick_any && park_vld && 32'(hold_count_q) < 32'(idle_cap);

  // Update budgets, holds and parked flags
  // Top-ups land at the end of phase 0 and grants at the end of phase 1, so
  // the two never meet, and a budget only grows under a pick already made.
  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      for (int s = 0; s < P; s++) begin
        budget_next[c][s] = budget_q[c][s];
        if (topup_vld_i && 32'(topup_im_i) == s / LANES) begin
          budget_next[c][s] = budget_next[c][s] + topup_i[s%LANES][c];
        end
        if (issue_grant && 32'(pick_cls) == c && 32'(grant_src) == s) begin
          budget_next[c][s] = budget_next[c][s] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
    end else begin
      budget_q <= budget_next;
    end
  end

  // A snapshot folds the pending park into the parked count, and a park of
  // the same cycle comes after it, so the park wins.
  always_comb begin
    hold_next      = hold_q;
    park_pend_next = park_pend_q;
    for (int s = 0; s < P; s++) begin
      if (hold_clr_i[s%LANES] && 32'(hold_im_i) == s / LANES) begin
        hold_next[s] = 1'b0;
      end
      if (fold_vld_i && 32'(fold_im_i) == s / LANES) begin
        park_pend_next[s] = 1'b0;
      end
      if (issue_park && 32'(park_idx) == s) begin
        hold_next[s]      = 1'b1;
        park_pend_next[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= '0;
      park_pend_q <= '0;
    end else begin
      hold_q      <= hold_next;
      park_pend_q <= park_pend_next;
    end
  end

  // Track credits outstanding
  logic [LANES-1:0][SumW-1:0] ret_part;
  logic [ SumW-1:0]           ret_sum_q;

  // The returns of a cycle are summed and taken off in the next cycle. A
  // credit can be held back by that cycle but never issued beyond the cap.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ret_part[lane] = SumW'(ret_i[lane]);
    end
    for (int span = 1; span < LANES; span = span * 2) begin
      for (int lane = 0; lane + span < LANES; lane = lane + 2 * span) begin
        ret_part[lane] = ret_part[lane] + ret_part[lane+span];
      end
    end
    ret_sum  = ret_part[0];
    out_rise = SumW'(outstanding_q) + SumW'(issue_grant || issue_park);
    out_fall = ret_sum_q + (ph_i ? SumW'(freed_i) : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      starved_q     <= 1'b0;
      ret_sum_q     <= '0;
    end else begin
      outstanding_q <= (out_fall >= out_rise) ? '0 : OutW'(out_rise - out_fall);
      ret_sum_q     <= ret_sum;
      if (ph_i) begin
        starved_q <= pick_any && 32'(outstanding_q) >= 32'(cap_i);
      end
    end
  end

  assign budget_o = budget_q;
  assign park_pend_o = park_pend_q;
  assign hold_o = hold_q;
  assign grant_o = issue_grant;
  assign grant_cls_o = pick_cls;
  assign grant_src_o = grant_src;
  assign park_o = issue_park;
  assign park_src_o = park_idx;
  assign starved_o = starved_q;
  assign outstanding_o = outstanding_q;

`ifndef SYNTHESIS
  a_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant_o || park_o) |-> 32'(outstanding_q) < 32'(cap_i))
  else $error("msf_credit_out: credit issued at the cap");

  a_paced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o || park_o) |-> token_q != '0)
  else $error("msf_credit_out: credit issued without a pacing token");

  a_token_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_q <= TokenMax)
  else $error("msf_credit_out: %0d pacing tokens", token_q);

  a_cap_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_q) <= CFG.credit_cap_max)
  else $error("msf_credit_out: %0d credits outstanding", outstanding_q);

  a_one_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant_o || park_o) |-> ph_i && !(grant_o && park_o))
  else $error("msf_credit_out: more than one credit in a slot");

  a_grant_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_o |-> pending[grant_cls_o][grant_src_o])
  else $error("msf_credit_out: grant without a request");

  a_idle_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    park_o |-> 32'(hold_count) < 32'(idle_cap) && !hold_q[park_src_o])
  else $error("msf_credit_out: idle credit beyond the limit or to a holder");

  a_topup_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) topup_vld_i |-> !ph_i && !grant_o)
  else $error("msf_credit_out: budget top-up outside phase 0");

  for (genvar s = 0; s < P; s++) begin : g_budget_chk
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
      a_budget_overflow :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        topup_vld_i && 32'(topup_im_i) == s / LANES
          |-> 32'(budget_q[c][s]) + 32'(topup_i[s%LANES][c]) <= 32'(BudgetMax))
      else $error("msf_credit_out: budget of source %0d class %0d overflows", s, c);
    end
  end

  a_hold_clear_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_clr_i != '0 |-> (hold_q[32'(hold_im_i)*LANES+:LANES] & hold_clr_i) == hold_clr_i)
  else $error("msf_credit_out: idle credit cleared at a source that holds none");

  a_budget_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_o |-> budget_q[grant_cls_o][grant_src_o] != '0)
  else $error("msf_credit_out: budget underflow");
`endif

endmodule
