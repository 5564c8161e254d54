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
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           ph_i,
    input  logic                                           run_i,
    input  logic  [        7:0]                            cap_i,
    input  logic  [        6:0]                            idle_limit_i,
    input  logic  [        2:0][        7:0]               weight_i,
    input  logic  [SHARE_W-1:0]                            share_i,
    input  logic  [      P-1:0]                            park_en_i,
    input  logic  [        3:0]                            freed_i,
    input  logic                                           stop_i,
    input  pace_t                                          pace_i,
    input  logic                                           fold_vld_i,
    input  logic  [  MOD_W-1:0]                            fold_im_i,
    input  logic                                           topup_vld_i,
    input  logic  [  MOD_W-1:0]                            topup_im_i,
    input  logic  [  LANES-1:0][NUM_CLS-1:0][BUDGET_W-1:0] topup_i,
    input  logic  [  MOD_W-1:0]                            hold_im_i,
    input  logic  [  LANES-1:0]                            hold_clr_i,
    input  logic  [  LANES-1:0][  OUT_W-1:0]               ret_i,
    output logic  [NUM_CLS-1:0][      P-1:0][BUDGET_W-1:0] budget_o,
    output logic  [      P-1:0]                            park_pend_o,
    output logic  [      P-1:0]                            hold_o,
    output logic                                           grant_o,
    output logic  [  CLS_W-1:0]                            grant_cls_o,
    output logic  [  SRC_W-1:0]                            grant_src_o,
    output logic                                           park_o,
    output logic  [  SRC_W-1:0]                            park_src_o,
    output logic                                           starved_o,
    output logic  [        8:0]                            outstanding_o
);

  localparam int unsigned NumWrr = NUM_CLS - 1;
  localparam int unsigned OutW = OUT_W;
  localparam int unsigned SumW = CTR_W + 4;
  localparam int unsigned HoldCntW = $clog2(P + 1);
  localparam logic [BUDGET_W-1:0] BudgetMax = '1;
  localparam logic [1:0] TokenMax = 2'd2;
  localparam logic [SHARE_W-1:0] ShareMax = '1;
  localparam int unsigned SumShareW = SHARE_W + 3;
  localparam int unsigned OwedMax = 8;
  localparam int unsigned OwedW = $clog2(3 * OwedMax + 1);
  localparam logic [OwedW-1:0] OwedZero = OwedW'(2 * OwedMax);
  localparam int unsigned FairEvery = 8;
  localparam int unsigned FairW = $clog2(FairEvery);
  localparam int unsigned QuietSlots = 4;
  localparam int unsigned QuietW = $clog2(QuietSlots + 1);
  localparam int unsigned ShareLag = 4;
  localparam int unsigned EpochSlots = 64;
  localparam int unsigned EpochW = $clog2(EpochSlots);
  localparam int unsigned WindowSlots = 8;
  localparam int unsigned WindowW = $clog2(WindowSlots);
  localparam int unsigned TookW = 7;
  localparam logic [TookW-1:0] TookMax = '1;
  localparam int unsigned TrickleEpochs = 8;
  localparam int unsigned TrickleW = $clog2(TrickleEpochs);
  localparam int unsigned UsedW = 7;
  localparam logic [UsedW-1:0] UsedMax = '1;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned Groups = P / GroupSize;
  localparam int unsigned GroupW = UsedW + $clog2(GroupSize);
  localparam int unsigned TotalW = UsedW + $clog2(P);

  logic [ NUM_CLS-1:0][        P-1:0][BUDGET_W-1:0] budget_q;
  logic [ NUM_CLS-1:0][        P-1:0][BUDGET_W-1:0] budget_next;
  logic [       P-1:0]                              hold_next;
  logic [       P-1:0]                              park_pend_next;
  logic [ NUM_CLS-1:0][        P-1:0]               pending;
  logic [       P-1:0]                              hold_q;
  logic [       P-1:0]                              park_pend_q;

  logic [ NUM_CLS-1:0]                              arb_vld;
  logic [ NUM_CLS-1:0][    SRC_W-1:0]               arb_idx;
  logic [ NUM_CLS-1:0]                              arb_adv;
  logic [ NUM_CLS-1:0][        P-1:0]               arb_gnt_unused;
  logic [       P-1:0]                              park_gnt;
  logic [ NUM_CLS-1:0]                              cls_any_q;
  logic [ NUM_CLS-1:0][    SRC_W-1:0]               cls_idx_q;

  logic [ NUM_CLS-1:0][        P-1:0]               arb_req;
  logic [ NUM_CLS-1:0]                              cls_under;
  logic [ NUM_CLS-1:0]                              cls_under_q;
  logic [ NUM_CLS-1:0]                              cls_avail;
  logic [ NUM_CLS-1:0]                              fair_now;
  logic [ NUM_CLS-1:0]                              cls_fair_q;
  logic [ NUM_CLS-1:0][    SRC_W-1:0]               cand_idx;
  logic [ NUM_CLS-1:0]                              fair_vld_unused;
  logic [ NUM_CLS-1:0][    SRC_W-1:0]               fair_idx;
  logic [ NUM_CLS-1:0]                              fair_adv;
  logic [ NUM_CLS-1:0][        P-1:0]               fair_gnt_unused;
  logic [ NUM_CLS-1:0][    FairW-1:0]               fair_cnt_q;

  logic [   CLS_W-1:0]                              wrr_cls_q;
  logic [         7:0]                              wrr_used_q;
  logic [ NUM_CLS-1:0]                              keep_turn;
  logic                                             wrr_more;
  logic                                             wrr_more_q;
  logic [   CLS_W-1:0]                              plain_cls;
  logic [   CLS_W-1:0]                              share_cls;
  logic [   CLS_W-1:0]                              pick_cls;
  logic                                             owed_swap;
  logic                                             owed_debt;
  logic [   CLS_W-1:0]                              pick_cls_q;
  logic [   CLS_W-1:0]                              plain_cls_q;
  logic                                             swap_q;
  logic                                             debt_q;
  logic                                             pick_any;
  logic [ NUM_CLS-1:1][    OwedW-1:0]               owed_q;

  logic [    OutW-1:0]                              outstanding_q;
  logic                                             room;
  logic                                             issue_grant;
  logic                                             issue_park;
  logic [   SRC_W-1:0]                              grant_src;

  logic [       P-1:0]                              park_req;
  logic                                             park_vld;
  logic [   SRC_W-1:0]                              park_idx;
  logic [HoldCntW-1:0]                              hold_count;
  logic [HoldCntW-1:0]                              hold_count_q;
  logic [         6:0]                              idle_cap;
  logic                                             starved_q;

  logic [         1:0]                              token_q;
  logic                                             drained_q;
  logic                                             earn;

  logic [    SumW-1:0]                              ret_sum;
  logic [    SumW-1:0]                              out_rise;
  logic [    SumW-1:0]                              out_fall;

  logic [       P-1:0][  SHARE_W-1:0]               share_q;
  logic [       P-1:0][  SHARE_W-1:0]               share_next;
  logic [       P-1:0][SumShareW-1:0]               share_sum;
  logic [       P-1:0]                              under_q;
  logic [       P-1:0]                              issue_to;
  logic [   LANES-1:0][    OUT_W-1:0]               ret_q;
  logic [   MOD_W-1:0]                              ret_im_q;
  logic                                             take_q;
  logic [  PORT_W-1:0]                              take_src_q;
  logic                                             busy_q;
  logic [  QuietW-1:0]                              quiet_q;
  logic                                             share_clear;
  logic                                             phase_q;

  logic [ NUM_CLS-1:0][        P-1:0]               offer;
  logic [       P-1:0]                              held_q;
  logic [       P-1:0]                              seen_q;
  logic [       P-1:0]                              seen_prev_q;
  logic [       P-1:0]                              seen_now;
  logic [  EpochW-1:0]                              epoch_q;
  logic [       P-1:0][    TookW-1:0]               took_q;
  logic [       P-1:0][    TookW-1:0]               took_next;
  logic [TrickleW-1:0]                              trickle_cnt_q;
  logic                                             trickle_q;
  logic                                             epoch_end;
  logic [       P-1:0]                              active_q;
  logic [       P-1:0]                              active_prev_q;
  logic [       P-1:0]                              active_next;
  logic                                             window_end;

  logic [       P-1:0]                              fresh_q;
  logic [       P-1:0]                              seen_old_q;
  logic [       P-1:0]                              seen_older_q;
  logic [       P-1:0]                              quiet;
  logic [       P-1:0]                              silent;
  logic [       P-1:0][    UsedW-1:0]               used;
  logic [       P-1:0]                              stale_any;
  logic [       P-1:0]                              used_over;
  logic [       P-1:0]                              kept_zero;
  logic [       P-1:0]                              refill_q;
  logic [       P-1:0]                              stale_in;
  logic [       P-1:0][    UsedW-1:0]               addend;
  logic [  Groups-1:0][   GroupW-1:0]               group_sum;
  logic [  Groups-1:0][   GroupW-1:0]               group_q;
  logic [  TotalW-1:0]                              total;
  logic [  TotalW-1:0]                              total_q;
  logic [  Groups-1:0][         2:0]               stale_group;
  logic [  Groups-1:0][         2:0]               stale_group_q;
  logic [         2:0]                              stale_step_q;
  logic [  TotalW-1:0]                              stale_slot_q;
  logic                                             crowded;
  logic [  TotalW-1:0]                              used_slot_q;
  logic                                             trickle_ok_q;
  logic                                             park_room_q;

  // Flag sources with budget left
  for (genvar c = 0; c < NUM_CLS; c++) begin : g_pend
    for (genvar s = 0; s < P; s++) begin : g_src
      assign pending[c][s] = budget_q[c][s] != '0;
    end
  end

  // Offer each arbiter the sources under the share, if any has a request
  // Held-back sources are left out of every pick, so the fallback past the
  // share never reaches them.
  for (genvar c = 0; c < NUM_CLS; c++) begin : g_share_req
    assign offer[c]     = pending[c] & (~held_q | refill_q | {P{trickle_q && trickle_ok_q}});
    assign cls_under[c] = (offer[c] & under_q) != '0;
    assign arb_req[c]   = cls_under[c] ? offer[c] & under_q : offer[c];
  end

  // Pick a source per class in phase 0
  // The under-share flags hold for the whole slot. A top-up at the end of
  // phase 0 can still add a request between the pointer and the pick, and
  // the pointer then moves past that source rather than the one granted.
  for (genvar c = 0; c < NUM_CLS; c++) begin : g_arb
    msf_rr_arb #(
        .N(P)
    ) u_arb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (arb_req[c]),
        .adv_i (arb_adv[c]),
        .gnt_o (arb_gnt_unused[c]),
        .idx_o (arb_idx[c]),
        .vld_o (arb_vld[c])
    );
  end

  // Pick every eighth source of a class regardless of the share
  // These picks have their own pointer, so a source whose count stays high
  // is still reached within FairEvery x P grants of its class.
  for (genvar c = 0; c < NUM_CLS; c++) begin : g_fair_arb
    msf_rr_arb #(
        .N(P)
    ) u_fair_arb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (offer[c]),
        .adv_i (fair_adv[c]),
        .gnt_o (fair_gnt_unused[c]),
        .idx_o (fair_idx[c]),
        .vld_o (fair_vld_unused[c])
    );

    assign fair_now[c] = share_i != '0 && 32'(fair_cnt_q[c]) == FairEvery - 1;
    assign cand_idx[c] = fair_now[c] ? fair_idx[c] : arb_idx[c];
  end

  // Choose the class in phase 0
  // Class 0 is strict. The weighted classes keep the turn until they have
  // used their weight or run dry, then pass it to the next class with work.
  // The share picks among the weighted classes whose candidate is under it
  // by the same order, and takes the slot from the class that the turn
  // alone would pick unless that class is already owed OwedMax grants.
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

  function automatic logic [CLS_W-1:0] turn_pick(input logic [NUM_CLS-1:0] avail);
    logic [CLS_W-1:0] second;
    logic [CLS_W-1:0] third;
    second = next_wrr(wrr_cls_q);
    third  = next_wrr(second);
    if (avail[wrr_cls_q] && wrr_more) begin
      return wrr_cls_q;
    end else if (avail[second]) begin
      return second;
    end else if (avail[third]) begin
      return third;
    end
    return wrr_cls_q;
  endfunction

  always_comb begin
    cls_avail = arb_vld;
    if (cls_under[NUM_CLS-1:1] != '0) begin
      cls_avail = cls_under;
    end
    plain_cls = turn_pick(arb_vld);
    share_cls = turn_pick(cls_avail);
    owed_debt = share_cls != plain_cls && owed_q[plain_cls] == OwedZero + OwedW'(OwedMax);
    owed_swap = share_cls != plain_cls && !owed_debt;
    if (arb_vld[0]) begin
      pick_cls = '0;
    end else if (owed_swap) begin
      pick_cls = share_cls;
    end else begin
      pick_cls = plain_cls;
    end
  end

  // Keep a local copy of the phase for the registers of the class choice
  // and the share. The phase input reaches the return sum, the unit's worst
  // path, and every flop enabled by it loads that input.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !ph_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cls_any_q    <= '0;
      cls_idx_q    <= '0;
      cls_under_q  <= '0;
      cls_fair_q   <= '0;
      pick_cls_q   <= '0;
      plain_cls_q  <= CLS_W'(1);
      swap_q       <= 1'b0;
      debt_q       <= 1'b0;
      wrr_more_q   <= 1'b0;
      hold_count_q <= '0;
      park_room_q  <= 1'b0;
    end else if (!phase_q) begin
      cls_any_q    <= arb_vld;
      cls_idx_q    <= cand_idx;
      cls_under_q  <= cls_under;
      cls_fair_q   <= fair_now;
      pick_cls_q   <= pick_cls;
      plain_cls_q  <= plain_cls;
      swap_q       <= !arb_vld[0] && owed_swap;
      debt_q       <= !arb_vld[0] && owed_debt;
      wrr_more_q   <= wrr_more;
      hold_count_q <= hold_count;
      park_room_q  <= 32'(hold_count) + 32'(stale_slot_q) < 32'(cap_i[7:1]);
    end
  end

  assign pick_any = |cls_any_q;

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
  assign grant_src = cls_idx_q[pick_cls_q];

  for (genvar c = 0; c < NUM_CLS; c++) begin : g_adv
    assign arb_adv[c]  = issue_grant && pick_cls_q == CLS_W'(c) && !cls_fair_q[c];
    assign fair_adv[c] = issue_grant && pick_cls_q == CLS_W'(c) && cls_fair_q[c];
  end

  // Advance the turn as the class the turn alone would pick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrr_cls_q  <= CLS_W'(1);
      wrr_used_q <= '0;
    end else if (issue_grant && pick_cls_q != '0) begin
      if (plain_cls_q == wrr_cls_q && wrr_more_q) begin
        wrr_used_q <= wrr_used_q + 1'b1;
      end else begin
        wrr_cls_q  <= plain_cls_q;
        wrr_used_q <= 8'd1;
      end
    end
  end

  // Count the grants owed to each weighted class and the grants of each class
  // An owed count is kept as an offset from OwedZero, since a class that
  // took slots from others is owed less than nothing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q     <= {NumWrr{OwedZero}};
      fair_cnt_q <= '0;
    end else if (issue_grant) begin
      fair_cnt_q[pick_cls_q] <= fair_cnt_q[pick_cls_q] + 1'b1;
      if (swap_q) begin
        owed_q[plain_cls_q] <= owed_q[plain_cls_q] + 1'b1;
        owed_q[pick_cls_q]  <= owed_q[pick_cls_q] - 1'b1;
      end
    end
  end

  // Park idle credits when nothing waits
  assign park_req = ~hold_q & park_en_i & ~held_q;

  msf_rr_arb #(
      .N(P)
  ) u_park_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (park_req),
      .adv_i (issue_park),
      .gnt_o (park_gnt),
      .idx_o (park_idx),
      .vld_o (park_vld)
  );

  always_comb begin
    hold_count = '0;
    for (int s = 0; s < P; s++) begin
      hold_count = hold_count + HoldCntW'(hold_q[s]);
    end
  end

  // Compare the holders with both limits side by side
  // Comparing against the smaller limit would put two comparators in
  // series on the late cap input.
  assign idle_cap = (idle_limit_i < cap_i[7:1]) ? idle_limit_i : cap_i[7:1];
  assign issue_park = ph_i && room && !pick_any && park_vld && 32'(hold_count_q) < 32'(idle_limit_i)
      && 32'(hold_count_q) < 32'(cap_i[7:1]) && park_room_q;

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
        if (issue_grant && 32'(pick_cls_q) == c && 32'(grant_src) == s) begin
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

  // Count the credits of each source until the egress takes the cell
  // The take report and the returns are registered first, because the
  // returns arrive late in the cycle. The outstanding count takes the
  // returns in the same cycle from its own register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q     <= 1'b0;
      take_src_q <= '0;
      ret_q      <= '0;
      ret_im_q   <= '0;
    end else begin
      take_q     <= pace_i.take;
      take_src_q <= pace_i.src;
      ret_q      <= ret_i;
      ret_im_q   <= hold_im_i;
    end
  end

  // Clear the counts after four quiet slots
  // A take report can come a few slots after the outstanding count has
  // fallen to zero, so the counts are cleared only once the count has been
  // zero and no take has come for QuietSlots whole slots.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      quiet_q <= '0;
    end else if (!phase_q) begin
      busy_q <= outstanding_q != '0 || take_q;
    end else begin
      busy_q <= 1'b0;
      if (busy_q || outstanding_q != '0 || take_q) begin
        quiet_q <= '0;
      end else if (32'(quiet_q) != QuietSlots) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  assign share_clear = 32'(quiet_q) == QuietSlots && outstanding_q == '0;

  function automatic logic [SHARE_W-1:0] share_clamp(input logic signed [SumShareW-1:0] sum);
    if (sum < 0) begin
      return '0;
    end else if (sum > SumShareW'(ShareMax)) begin
      return ShareMax;
    end
    return SHARE_W'(sum);
  endfunction

  // Sum the changes of a cycle once and clamp the result
  // A credit issued in the cycle of a clear still counts. Both outcomes of
  // the issue are formed from registers, because the issue of an idle
  // credit comes late from the enables through the park arbiter.
  always_comb begin
    for (int s = 0; s < P; s++) begin
      logic signed [SumShareW-1:0] base;
      logic        [  SHARE_W-1:0] next_kept;
      logic        [  SHARE_W-1:0] next_issued;
      base = share_clear ? '0 : SumShareW'(share_q[s]);
      if (take_q && 32'(take_src_q) == s) begin
        base = base - SumShareW'(1);
      end
      if (32'(ret_im_q) == s / LANES) begin
        base = base - SumShareW'(ret_q[s%LANES]);
      end
      next_kept     = share_clamp(base);
      kept_zero[s]  = next_kept == '0;
      next_issued   = share_clamp(base + SumShareW'(1));
      issue_to[s]   = (issue_grant && 32'(grant_src) == s) || (issue_park && park_gnt[s]);
      share_sum[s]  = base + SumShareW'(issue_to[s]);
      share_next[s] = issue_to[s] ? next_issued : next_kept;
    end
  end

  // Take the under-share flags once per slot, at the end of phase 1, from
  // the counts as they stood at the start of that cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_q <= '0;
      under_q <= '1;
    end else begin
      share_q <= share_next;
      if (phase_q) begin
        for (int s = 0; s < P; s++) begin
          under_q[s] <= share_i == '0 || share_q[s] < share_i;
        end
      end
    end
  end

  // Hold back sources with many credits
  // A source above a quarter of the cap is held back while none of its
  // cells has reached the egress since the start of the previous epoch. A
  // count of 0 counts as a take, so a flow that starts from nothing is not
  // held before its first take. While the stale total is above a quarter
  // of the cap every source with a stale count is held back, and while the
  // used total is above half the cap every source with a used count above
  // cap / 32. A held-back source still gets one credit for a take.
  always_comb begin
    for (int s = 0; s < P; s++) begin
      seen_now[s] = (take_q && 32'(take_src_q) == s) || share_q[s] == '0;
    end
  end

  assign epoch_end = phase_q && 32'(epoch_q) == EpochSlots - 1;
  assign crowded   = 32'(total_q) > 32'(cap_i[7:2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q      <= '0;
      seen_q       <= '0;
      seen_prev_q  <= '0;
      seen_old_q   <= '0;
      seen_older_q <= '0;
      held_q       <= '0;
      trickle_ok_q <= 1'b0;
      stale_slot_q <= '0;
    end else begin
      if (epoch_end) begin
        seen_q       <= '0;
        seen_prev_q  <= seen_q | seen_now;
        seen_old_q   <= seen_prev_q;
        seen_older_q <= seen_old_q;
      end else begin
        seen_q <= seen_q | seen_now;
      end
      if (phase_q) begin
        epoch_q      <= epoch_q + 1'b1;
        trickle_ok_q <= 32'(total_q) <= 32'(cap_i[7:2]) + 32'(cap_i[7:3])
            && 32'(used_slot_q) <= 32'(cap_i[7:1]);
        stale_slot_q <= total_q;
        for (int s = 0; s < P; s++) begin
          held_q[s] <= (32'(share_q[s]) > 32'(cap_i[7:2]) && quiet[s])
              || (crowded && stale_any[s])
              || (32'(used_slot_q) > 32'(cap_i[7:1]) && used_over[s]);
        end
      end
    end
  end

  // Flag sources with a take or a zero count in this window or the last
  // Windows are an eighth of an epoch, so every epoch end is a window end.
  assign window_end = phase_q && &epoch_q[WindowW-1:0];

  always_comb begin
    for (int s = 0; s < P; s++) begin
      active_next[s] = active_q[s] || seen_now[s] || (active_prev_q[s] && !window_end);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= '0;
      active_prev_q <= '0;
    end else if (window_end) begin
      active_q      <= '0;
      active_prev_q <= active_q | seen_now;
    end else begin
      active_q <= active_q | seen_now;
    end
  end

  // Count recent takes, halved at the end of every epoch
  // At a steady rate r per slot the count stays between 64 r and 128 r.
  // The count is cleared with the next value of the active flag rather
  // than the present one, so it is 0 in the first cycle a source is not
  // active. A take makes the source active, so a take after a lapse counts 1.
  always_comb begin
    for (int s = 0; s < P; s++) begin
      took_next[s] = epoch_end ? took_q[s] >> 1 : took_q[s];
      if (take_q && 32'(take_src_q) == s && took_next[s] != TookMax) begin
        took_next[s] = took_next[s] + 1'b1;
      end
      if (!active_next[s]) begin
        took_next[s] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      took_q <= '0;
    end else begin
      took_q <= took_next;
    end
  end

  // Give a source one credit back for each take, held back or not
  // A source held back with cells flowing keeps its count, so a flow is
  // never held below its rate, while a starved port that launches a cell
  // now and then gets no more than the credit it used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_q <= '0;
    end else begin
      for (int s = 0; s < P; s++) begin
        if (take_q && 32'(take_src_q) == s) begin
          refill_q[s] <= 1'b1;
        end else if (issue_grant && 32'(grant_src) == s) begin
          refill_q[s] <= 1'b0;
        end
      end
    end
  end

  // Mark sources whose last take left their count at 0
  // A count that falls to 0 by returns leaves the flag as it was, so the
  // credit-hold return of a starved source does not make it fresh again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '1;
    end else if (share_clear) begin
      fresh_q <= '1;
    end else begin
      for (int s = 0; s < P; s++) begin
        if (take_q && 32'(take_src_q) == s) begin
          fresh_q[s] <= kept_zero[s];
        end
      end
    end
  end

  // Form the used counts and the totals' terms
  // A used count leaves out the idle credit and twice the recent takes,
  // rounded down to a multiple of 8, so a flow's own credits in flight
  // never count and the odd take of a starved port that launches now and
  // then earns it no room. A source whose takes stop loses the allowance
  // once it is not active. The count is clamped at 127 before it is
  // summed. The thresholds are at most 64, so every comparison of a total
  // gives the exact result.
  always_comb begin
    for (int s = 0; s < P; s++) begin
      logic [SHARE_W:0]   over;
      logic [SHARE_W-1:0] less;
      over          = {1'b0, share_q[s]} - {1'b0, took_q[s][TookW-1:2], 2'b00, hold_q[s] && share_q[s] != '0};
      less          = over[SHARE_W] ? '0 : over[SHARE_W-1:0];
      used[s]       = (less > SHARE_W'(UsedMax)) ? UsedMax : UsedW'(less);
      quiet[s]      = !(seen_q[s] || seen_prev_q[s]);
      silent[s]     = quiet[s] && !seen_old_q[s] && !seen_older_q[s];
      stale_in[s]   = silent[s] || !fresh_q[s];
      used_over[s]  = less > SHARE_W'(cap_i[7:5]);
      stale_any[s]  = stale_in[s] && used_over[s];
      addend[s]     = (phase_q && !stale_any[s]) ? '0 : used[s];
    end
  end

  // Count the stale sources of each group
  // The stale terms enter the tree whole, and cap / 32 is taken off the
  // total once for each stale source, so no source needs a subtracter.
  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      stale_group[group] = phase_q ? 3'(stale_any[GroupSize*group]) + 3'(stale_any[GroupSize*group+1])
          + 3'(stale_any[GroupSize*group+2]) + 3'(stale_any[GroupSize*group+3]) : '0;
    end
  end

  // Sum both totals on one adder tree, in two registered stages
  // The stale terms enter in phase 1 and the used counts in phase 0, so the
  // total register holds the stale total in phase 1 and the used total in
  // phase 0, each from the counts of two cycles before.
  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      group_sum[group] = (GroupW'(addend[GroupSize*group]) + GroupW'(addend[GroupSize*group+1]))
          + (GroupW'(addend[GroupSize*group+2]) + GroupW'(addend[GroupSize*group+3]));
    end
  end

  always_comb begin
    logic [Groups-1:0][TotalW-1:0] part;
    logic [Groups-1:0][TotalW-1:0] count;
    for (int group = 0; group < Groups; group++) begin
      part[group] = TotalW'(group_q[group]);
    end
    for (int span = 1; span < Groups; span = span * 2) begin
      for (int group = 0; group + span < Groups; group = group + 2 * span) begin
        part[group] = part[group] + part[group+span];
      end
    end
    for (int group = 0; group < Groups; group++) begin
      count[group] = TotalW'(stale_group_q[group]);
    end
    for (int span = 1; span < Groups; span = span * 2) begin
      for (int group = 0; group + span < Groups; group = group + 2 * span) begin
        count[group] = count[group] + count[group+span];
      end
    end
    total = part[0] - count[0] * TotalW'(stale_step_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q       <= '0;
      stale_group_q <= '0;
      stale_step_q  <= '0;
      total_q       <= '0;
      used_slot_q   <= '0;
    end else begin
      group_q       <= group_sum;
      stale_group_q <= stale_group;
      stale_step_q  <= cap_i[7:5];
      total_q       <= total;
      if (!phase_q) begin
        used_slot_q <= total_q;
      end
    end
  end

  // Offer the held-back sources for one grant every eighth epoch
  // A count left high by cells lost after the OM read looks like a starved
  // source, and only a credit whose cell reaches the egress can show it.
  // The offer waits while the stale total is above three eighths of the cap
  // or the used total above half of it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trickle_cnt_q <= '0;
      trickle_q     <= 1'b0;
    end else begin
      if (epoch_end) begin
        trickle_cnt_q <= trickle_cnt_q + 1'b1;
      end
      if (epoch_end && 32'(trickle_cnt_q) == TrickleEpochs - 1) begin
        trickle_q <= 1'b1;
      end else if (issue_grant && held_q[grant_src] && !refill_q[grant_src]) begin
        trickle_q <= 1'b0;
      end
    end
  end

  assign budget_o = budget_q;
  assign park_pend_o = park_pend_q;
  assign hold_o = hold_q;
  assign grant_o = issue_grant;
  assign grant_cls_o = pick_cls_q;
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

  // The share checks below hold while no cell is lost between the OM read
  // and the egress report. A testbench that drops such cells clears this.
  bit share_exact = 1'b1;

  a_class0_strict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_o && cls_any_q[0] |-> grant_cls_o == '0)
  else $error("msf_credit_out: weighted grant while class 0 waits");

  a_share_soft :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_o && !under_q[grant_src_o] && !cls_fair_q[grant_cls_o]
      |-> (grant_cls_o == '0) ? !cls_under_q[0] : (cls_under_q[NUM_CLS-1:1] == '0 || debt_q))
  else $error("msf_credit_out: grant over the share while a source under it waits");

  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ph_i && room && $past(
      offer != '0
  ) |-> grant_o)
  else $error("msf_credit_out: no credit issued with a request waiting");

  a_owed_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(owed_q[1]) + 32'(owed_q[2]) + 32'(owed_q[3]) == 3 * 32'(OwedZero)
      && 32'(owed_q[1]) <= 32'(OwedZero) + OwedMax && 32'(owed_q[2]) <= 32'(OwedZero) + OwedMax
      && 32'(owed_q[3]) <= 32'(OwedZero) + OwedMax)
  else $error("msf_credit_out: owed grants out of range");

  for (genvar s = 0; s < P; s++) begin : g_share_chk
    a_share_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(
        share_sum[s]
    ) < 0 ? share_next[s] == '0 : $signed(
        share_sum[s]
    ) > $signed(
        SumShareW'(ShareMax)
    ) ? share_next[s] == ShareMax : 32'(share_next[s]) == 32'(share_sum[s]))
    else $error("msf_credit_out: share count of source %0d wraps", s);

    a_share_no_clamp :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !share_exact) $signed(
        share_sum[s]
    ) >= 0 && $signed(
        share_sum[s]
    ) <= $signed(
        SumShareW'(ShareMax)
    ))
    else $error("msf_credit_out: share count of source %0d clamped", s);
  end

  function automatic int unsigned share_total();
    int unsigned shares;
    shares = 0;
    for (int s = 0; s < P; s++) shares += 32'(share_q[s]);
    return shares;
  endfunction

  a_share_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !share_exact)
    share_total() <= 32'(outstanding_q) + ShareLag)
  else $error("msf_credit_out: %0d counted against %0d outstanding", share_total(), outstanding_q);

  a_phase_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> phase_q == ph_i)
  else $error("msf_credit_out: phase copy out of step");

  a_take_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_q |-> 32'(take_src_q) < P)
  else $error("msf_credit_out: take report names no source");

  a_held_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(grant_o && held_q[grant_src_o] && !trickle_q && !refill_q[grant_src_o])
      && !(park_o && held_q[park_src_o]))
  else $error("msf_credit_out: credit issued to a held-back source");

  a_budget_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_o |-> budget_q[grant_cls_o][grant_src_o] != '0)
  else $error("msf_credit_out: budget underflow");

  // Form the terms again from the registers, in whole numbers
  // A used count is clamped at 127 before cap / 32 is taken off its stale term.
  int unsigned stale_check[P];
  int unsigned stale_sum;
  int unsigned used_sum;
  logic [P-1:0] stale_hold;
  logic [P-1:0] used_hold;

  always_comb begin
    stale_sum = 0;
    used_sum  = 0;
    for (int s = 0; s < P; s++) begin
      int unsigned whole;
      bit quiet_s;
      bit silent_s;
      whole = 32'(share_q[s]);
      if (hold_q[s] && whole != 0) whole = whole - 1;
      whole = (whole > 8 * (32'(took_q[s]) / 4)) ? whole - 8 * (32'(took_q[s]) / 4) : 0;
      quiet_s = !(seen_q[s] || seen_prev_q[s]);
      silent_s = quiet_s && !seen_old_q[s] && !seen_older_q[s];
      stale_check[s] = (silent_s || !fresh_q[s]) && whole > 32'(cap_i[7:5])
          ? ((whole > 32'(UsedMax)) ? 32'(UsedMax) : whole) - 32'(cap_i[7:5]) : 0;
      stale_hold[s] = stale_check[s] != 0;
      used_hold[s] = whole > 32'(cap_i[7:5]);
      stale_sum += stale_check[s];
      used_sum += (whole > 32'(UsedMax)) ? 32'(UsedMax) : whole;
    end
  end

  // Keep the sums of the last two cycles and the holds they cause
  int unsigned stale_lag1;
  int unsigned stale_lag2;
  int unsigned used_lag1;
  int unsigned used_lag2;
  int unsigned used_kept;
  int unsigned stale_kept;
  logic [P-1:0] crowded_held;
  logic [P-1:0] full_held;
  logic trickle_allowed;
  logic [6:0] park_half;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_lag1 <= 0;
      stale_lag2 <= 0;
      used_lag1 <= 0;
      used_lag2 <= 0;
      used_kept <= 0;
      stale_kept <= 0;
      crowded_held <= '0;
      full_held <= '0;
      trickle_allowed <= 1'b0;
      park_half <= '0;
    end else begin
      stale_lag1 <= stale_sum;
      stale_lag2 <= stale_lag1;
      used_lag1 <= used_sum;
      used_lag2 <= used_lag1;
      if (!ph_i) begin
        used_kept <= used_lag2;
        park_half  <= cap_i[7:1];
      end else begin
        stale_kept <= stale_lag2;
        for (int s = 0; s < P; s++) begin
          crowded_held[s] <= stale_lag2 > 32'(cap_i[7:2]) && stale_hold[s];
          full_held[s] <= used_kept > 32'(cap_i[7:1]) && used_hold[s];
        end
        trickle_allowed <= stale_lag2 <= 32'(cap_i[7:2]) + 32'(cap_i[7:3])
            && used_kept <= 32'(cap_i[7:1]);
      end
    end
  end

  a_stale_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ph_i |-> 32'(total_q) == stale_lag2)
  else
    $error(
        "msf_credit_out: stale total %0d, stale counts of the slot before %0d", total_q, stale_lag2
    );

  a_used_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ph_i |-> 32'(total_q) == used_lag2)
  else
    $error(
        "msf_credit_out: used total %0d, used counts of the slot before %0d", total_q, used_lag2
    );

  a_crowded_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(grant_o && crowded_held[grant_src_o] && !(trickle_q && trickle_allowed)
      && !refill_q[grant_src_o]) && !(park_o && crowded_held[park_src_o]))
  else $error("msf_credit_out: credit issued to a stale source while crowded");

  a_full_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(grant_o && full_held[grant_src_o] && !(trickle_q && trickle_allowed)
      && !refill_q[grant_src_o]) && !(park_o && full_held[park_src_o]))
  else $error("msf_credit_out: credit issued to a source with a used count while full");

  a_trickle_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_o && held_q[grant_src_o] && !refill_q[grant_src_o] |-> trickle_q && trickle_allowed)
  else $error("msf_credit_out: trickle grant with the stale total above half the cap");

  a_park_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    park_o |-> 32'(hold_count_q) + stale_kept < 32'(park_half))
  else
    $error(
        "msf_credit_out: idle credit parked with %0d holders and a stale total of %0d",
        hold_count_q,
        stale_kept
    );

  // Count the slots since each source's last take or zero count
  localparam int unsigned SinceNone = 1024;
  int unsigned slots_from_reset;
  int unsigned since_seen[P];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_from_reset <= 0;
      for (int s = 0; s < P; s++) since_seen[s] <= SinceNone;
    end else begin
      for (int s = 0; s < P; s++) begin
        int unsigned age;
        age = ((take_q && 32'(take_src_q) == s) || share_q[s] == '0) ? 0 : since_seen[s];
        since_seen[s] <= (ph_i && age < SinceNone) ? age + 1 : age;
      end
      if (ph_i) slots_from_reset <= slots_from_reset + 1;
    end
  end

  // A source is active while its last take or zero count lies in this
  // window or the one before, and its recent takes are 0 while it is not
  for (genvar s = 0; s < P; s++) begin : g_active_chk
    a_active_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (active_q[s] || active_prev_q[s])
        == (since_seen[s] <= slots_from_reset % WindowSlots + WindowSlots))
    else
      $error(
          "msf_credit_out: source %0d active %0b, %0d slots since its last take or zero count",
          s,
          active_q[s] || active_prev_q[s],
          since_seen[s]
      );

    a_took_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(active_q[s] || active_prev_q[s]) |-> took_q[s] == '0)
    else $error("msf_credit_out: source %0d not active with %0d recent takes", s, took_q[s]);
  end
`endif

endmodule
