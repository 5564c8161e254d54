// Credit issue model of one output

module tb_issue_check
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
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          ph_i,
    input logic                                          run_i,
    input logic [        7:0]                            cap_i,
    input logic [        6:0]                            idle_limit_i,
    input logic [        2:0][        7:0]               weight_i,
    input logic [        7:0]                            share_i,
    input logic [      P-1:0]                            park_en_i,
    input logic [        3:0]                            freed_i,
    input logic                                          stop_i,
    input pace_t                                         pace_i,
    input logic                                          topup_vld_i,
    input logic [  MOD_W-1:0]                            topup_im_i,
    input logic [  LANES-1:0][NUM_CLS-1:0][BUDGET_W-1:0] topup_i,
    input logic [  MOD_W-1:0]                            hold_im_i,
    input logic [  LANES-1:0]                            hold_clr_i,
    input logic [  LANES-1:0][  OUT_W-1:0]               ret_i,
    input logic                                          grant_o,
    input logic [  CLS_W-1:0]                            grant_cls_o,
    input logic [  SRC_W-1:0]                            grant_src_o,
    input logic                                          park_o,
    input logic [  SRC_W-1:0]                            park_src_o,
    input logic [        8:0]                            outstanding_o,
    input logic [      P-1:0][        7:0]               dut_share_i,
    input logic [      P-1:0][        6:0]               dut_took_i
);

  localparam int unsigned ShareMax = 255;
  localparam int unsigned TokenMax = 2;
  localparam int unsigned OwedMax = 8;
  localparam int unsigned FairEvery = 8;
  localparam int unsigned QuietSlots = 4;
  localparam int unsigned EpochSlots = 64;
  localparam int unsigned WindowSlots = 8;

  // Model state, named after the specification
  int unsigned budget      [NUM_CLS][P];
  bit          hold        [P];
  int unsigned hold_count_q;
  bit          cls_any_q   [NUM_CLS];
  bit          cls_under_q [NUM_CLS];
  bit          cls_fair_q  [NUM_CLS];
  int unsigned cls_idx_q   [NUM_CLS];
  int unsigned pick_cls_q;
  int unsigned plain_cls_q;
  bit          swap_q;
  bit          debt_q;
  bit          wrr_more_q;
  int unsigned ptr         [NUM_CLS];
  int unsigned fair_ptr    [NUM_CLS];
  int unsigned fair_cnt    [NUM_CLS];
  int          owed        [NUM_CLS];
  int unsigned park_ptr;
  int unsigned wrr_cls;
  int unsigned wrr_used;
  int unsigned outstanding;
  int unsigned ret_sum_q;
  int unsigned tokens;
  bit          drained_q;
  int unsigned count       [P];
  bit          under       [P];
  bit          take_q;
  int unsigned take_src_q;
  int unsigned ret_q       [LANES];
  int unsigned ret_im_q;
  bit          busy_q;
  int unsigned quiet;
  bit          held        [P];
  bit          seen        [P];
  bit          seen_prev   [P];
  int unsigned epoch;
  int unsigned took        [P];
  int          last_seen   [P];
  int unsigned slot_count;
  int unsigned trickle_cnt;
  bit          trickle;
  bit          trickle_ok;
  bit          fresh       [P];
  bit          refill      [P];
  bit          kept_zero   [P];
  bit          seen_old    [P];
  bit          seen_older  [P];
  int unsigned stale_total_before;
  int unsigned used_total_before;
  int unsigned used_total_latest;
  int unsigned park_stale;
  bit          park_room_q;

  // Tallies the testbench reads
  int unsigned checks = 0;
  int unsigned grants = 0;
  int unsigned parks = 0;
  int unsigned grants_cls[NUM_CLS] = '{0, 0, 0, 0};
  int unsigned over_grants = 0;
  int unsigned share_decided = 0;
  int unsigned class0_over = 0;
  int unsigned fair_grants = 0;
  int unsigned swaps = 0;
  int unsigned debts = 0;
  int unsigned take_falls = 0;
  int unsigned ret_falls = 0;
  int unsigned clears = 0;
  int unsigned clear_issues = 0;
  int unsigned clamps = 0;
  int unsigned held_quiet = 0;
  int unsigned held_crowded = 0;
  int unsigned held_full = 0;
  int unsigned park_limited = 0;
  int unsigned stale_total_peak = 0;
  int unsigned held_waits = 0;
  int unsigned trickle_grants = 0;
  int unsigned refill_grants = 0;
  int unsigned took_clears = 0;

  function automatic int pick(input bit req[P], input int unsigned from);
    for (int step = 0; step < P; step++) begin
      int unsigned at;
      at = (from + step) % P;
      if (req[at]) return int'(at);
    end
    return -1;
  endfunction

  function automatic int unsigned next_wrr(input int unsigned cls);
    return cls == NUM_CLS - 1 ? 1 : cls + 1;
  endfunction

  // The turn order over the weighted classes offered
  function automatic int unsigned turn_pick(input bit avail[NUM_CLS], input bit more);
    int unsigned second;
    int unsigned third;
    second = next_wrr(wrr_cls);
    third  = next_wrr(second);
    if (avail[wrr_cls] && more) return wrr_cls;
    if (avail[second]) return second;
    if (avail[third]) return third;
    return wrr_cls;
  endfunction

  function automatic void model_reset();
    foreach (budget[c, s]) budget[c][s] = 0;
    foreach (hold[s]) hold[s] = 1'b0;
    foreach (count[s]) count[s] = 0;
    foreach (under[s]) under[s] = 1'b1;
    foreach (held[s]) held[s] = 1'b0;
    foreach (seen[s]) seen[s] = 1'b0;
    foreach (seen_prev[s]) seen_prev[s] = 1'b0;
    epoch = 0;
    foreach (took[s]) took[s] = 0;
    foreach (last_seen[s]) last_seen[s] = -1;
    slot_count = 0;
    trickle_cnt = 0;
    trickle = 1'b0;
    trickle_ok = 1'b0;
    foreach (fresh[s]) fresh[s] = 1'b1;
    foreach (refill[s]) refill[s] = 1'b0;
    foreach (seen_old[s]) seen_old[s] = 1'b0;
    foreach (seen_older[s]) seen_older[s] = 1'b0;
    stale_total_before = 0;
    used_total_before = 0;
    used_total_latest = 0;
    park_stale = 0;
    park_room_q = 1'b0;
    stale_total_peak = 0;
    for (int c = 0; c < NUM_CLS; c++) begin
      cls_any_q[c] = 1'b0;
      cls_under_q[c] = 1'b0;
      cls_fair_q[c] = 1'b0;
      cls_idx_q[c] = 0;
      ptr[c] = 0;
      fair_ptr[c] = 0;
      fair_cnt[c] = 0;
      owed[c] = 0;
    end
    foreach (ret_q[l]) ret_q[l] = 0;
    pick_cls_q = 0;
    plain_cls_q = 1;
    swap_q = 1'b0;
    debt_q = 1'b0;
    wrr_more_q = 1'b0;
    hold_count_q = 0;
    park_ptr = 0;
    wrr_cls = 1;
    wrr_used = 0;
    outstanding = 0;
    ret_sum_q = 0;
    tokens = TokenMax;
    drained_q = 1'b0;
    take_q = 1'b0;
    take_src_q = 0;
    ret_im_q = 0;
    busy_q = 1'b0;
    quiet = 0;
  endfunction

  initial model_reset();

  // Step the model on the values of the cycle, as the flops of the design do
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_reset();
    end else begin
      bit pending[NUM_CLS][P];
      bit req[NUM_CLS][P];
      bit any[NUM_CLS];
      bit has_under[NUM_CLS];
      bit avail[NUM_CLS];
      bit fair_now[NUM_CLS];
      int win[NUM_CLS];
      int fair_win[NUM_CLS];
      bit park_req[P];
      bit under_w;
      bit more;
      bit room;
      bit issue_grant;
      bit issue_park;
      bit earn;
      bit clear;
      int park_idx;
      int unsigned plain;
      int unsigned share_cls;
      int unsigned idle_cap;
      int unsigned cls;
      int unsigned src;
      int unsigned rise;
      int unsigned fall;
      int unsigned holders;
      int unsigned count_old[P];
      bit seen_now[P];
      bit held_old[P];
      bit refill_old[P];
      bit heavy;
      bit quiet_s;
      bit crowded;
      bit rule_crowded;
      bit rule_full;
      bit silent_s;
      bit full;
      int unsigned used[P];
      int unsigned stale[P];
      int unsigned stale_total;
      int unsigned used_total;

      // Candidates: sources under the share first, else every pending
      // source, and every eighth grant of a class from all pending sources,
      // in every case leaving out the held-back sources but for one credit
      // per take
      foreach (held[s]) held_old[s] = held[s];
      foreach (refill[s]) refill_old[s] = refill[s];
      foreach (pending[c, s]) begin
        pending[c][s] = budget[c][s] != 0 && (!held[s] || refill[s] || (trickle && trickle_ok));
      end
      for (int c = 0; c < NUM_CLS; c++) begin
        for (int s = 0; s < P; s++) begin
          if (budget[c][s] != 0 && held[s] && !refill[s] && !(trickle && trickle_ok)) held_waits++;
        end
        has_under[c] = 1'b0;
        for (int s = 0; s < P; s++) has_under[c] |= pending[c][s] && under[s];
        for (int s = 0; s < P; s++) req[c][s] = pending[c][s] && (under[s] || !has_under[c]);
        win[c] = pick(req[c], ptr[c]);
        fair_win[c] = pick(pending[c], fair_ptr[c]);
        any[c] = win[c] >= 0;
        fair_now[c] = share_i != 0 && fair_cnt[c] == FairEvery - 1;
      end

      // Issue in phase 1 by the choice registered in phase 0
      room = run_i && !stop_i && tokens != 0 && outstanding < 32'(cap_i);
      issue_grant = 1'b0;
      issue_park = 1'b0;
      cls = 0;
      src = 0;
      park_idx = -1;
      if (ph_i) begin
        issue_grant = room && (cls_any_q[0] || cls_any_q[1] || cls_any_q[2] || cls_any_q[3]);
        if (issue_grant) begin
          cls = pick_cls_q;
          src = cls_idx_q[cls];
        end
        foreach (park_req[s]) park_req[s] = !hold[s] && park_en_i[s] && !held[s];
        park_idx = pick(park_req, park_ptr);
        idle_cap = (32'(idle_limit_i) < 32'(cap_i[7:1])) ? 32'(idle_limit_i) : 32'(cap_i[7:1]);
        issue_park = room && !issue_grant && park_idx >= 0 && hold_count_q < idle_cap && park_room_q;
        if (room && !issue_grant && park_idx >= 0 && hold_count_q < idle_cap && !park_room_q) park_limited++;
        if (issue_park) src = park_idx;
      end

      // Compare the design's issue with the model's
      if (grant_o !== issue_grant || park_o !== issue_park
          || (issue_grant && (grant_cls_o !== CLS_W'(cls) || grant_src_o !== SRC_W'(src)))
          || (issue_park && park_src_o !== SRC_W'(src))) begin
        $fatal(1, "%m: phase %0b grant %0b class %0d source %0d park %0b source %0d, model grant %0b class %0d park %0b source %0d",
               ph_i, grant_o, grant_cls_o, grant_src_o, park_o, park_src_o, issue_grant, cls,
               issue_park, src);
      end
      if (32'(outstanding_o) != outstanding) begin
        $fatal(1, "%m: %0d credits outstanding, model %0d", outstanding_o, outstanding);
      end
      for (int s = 0; s < P; s++) begin
        if (32'(dut_share_i[s]) != count[s]) begin
          $fatal(1, "%m: share count of source %0d is %0d, model %0d", s, dut_share_i[s], count[s]);
        end
        if (32'(dut_took_i[s]) != took[s]) begin
          $fatal(1, "%m: recent takes of source %0d are %0d, model %0d", s, dut_took_i[s], took[s]);
        end
      end
      checks++;

      // Tally the cases the directed tests rely on
      if (issue_grant) begin
        grants++;
        grants_cls[cls]++;
        if (!under[src]) over_grants++;
        if (cls == 0 && !under[src]) begin
          for (int c = 1; c < NUM_CLS; c++) if (cls_under_q[c]) class0_over++;
        end
        if (cls_fair_q[cls] && !under[src] && cls_under_q[cls]) fair_grants++;
        if (swap_q) swaps++;
        if (debt_q) debts++;
        if (!cls_fair_q[cls] && pick(pending[cls], ptr[cls]) != int'(src)) share_decided++;
      end
      if (issue_park) parks++;

      // Share counts: one sum of the issue, the take report and the returns
      // of the cycle before, from zero after four quiet slots
      clear = quiet == QuietSlots && outstanding == 0;
      if ((issue_grant || issue_park) && clear) clear_issues++;
      for (int s = 0; s < P; s++) begin
        int sum;
        int kept;
        count_old[s] = count[s];
        sum = clear ? 0 : int'(count[s]);
        if (clear && count[s] != 0) clears++;
        if ((issue_grant || issue_park) && src == s) sum++;
        if (take_q && take_src_q == s) begin
          sum--;
          if (count[s] != 0) take_falls++;
        end
        if (ret_im_q == s / LANES) begin
          sum -= int'(ret_q[s%LANES]);
          if (ret_q[s%LANES] != 0 && count[s] != 0) ret_falls++;
        end
        kept = ((issue_grant || issue_park) && src == s) ? sum - 1 : sum;
        kept_zero[s] = kept <= 0;
        if (sum < 0 || sum > int'(ShareMax)) clamps++;
        count[s] = (sum < 0) ? 0 : (sum > int'(ShareMax)) ? ShareMax : sum;
      end
      if (ph_i) begin
        for (int s = 0; s < P; s++) under[s] = share_i == 0 || count_old[s] < 32'(share_i);
      end

      // Used counts: the share count less the idle credit and eight times
      // a quarter of the recent takes, not below 0. Stale counts: the used count less
      // cap / 32 while silent or not fresh. Used total: every used count.
      stale_total = 0;
      used_total = 0;
      for (int s = 0; s < P; s++) begin
        used[s] = (hold[s] && count_old[s] != 0) ? count_old[s] - 1 : count_old[s];
        used[s] = (used[s] > 8 * (took[s] / 4)) ? used[s] - 8 * (took[s] / 4) : 0;
        quiet_s = !(seen[s] || seen_prev[s]);
        silent_s = quiet_s && !seen_old[s] && !seen_older[s];
        stale[s] = (silent_s || !fresh[s]) && used[s] > 32'(cap_i) / 32
                   ? used[s] - 32'(cap_i) / 32 : 0;
        stale_total += stale[s];
        used_total += used[s];
      end

      // Held back: above a quarter of the cap with no take and no zero
      // count since the previous epoch began, or a stale count above 0
      // while crowded, or a used count above cap / 32 while full. Crowded
      // takes the stale total of phase 1 of the slot before, and full the
      // used total of phase 0 of the slot before.
      crowded = stale_total_before > 32'(cap_i) / 4;
      full = used_total_before > 32'(cap_i) / 2;
      for (int s = 0; s < P; s++) begin
        seen_now[s] = (take_q && take_src_q == s) || count_old[s] == 0;
        if (ph_i) begin
          heavy = count_old[s] > 32'(cap_i) / 4;
          quiet_s = !(seen[s] || seen_prev[s]);
          silent_s = quiet_s && !seen_old[s] && !seen_older[s];
          rule_crowded = crowded && stale[s] != 0;
          rule_full = full && used[s] > 32'(cap_i) / 32;
          held[s] = (heavy && quiet_s) || rule_crowded || rule_full;
          if (heavy && quiet_s) held_quiet++;
          if (rule_crowded) held_crowded++;
          if (rule_full) held_full++;
        end
      end
      if (ph_i) begin
        trickle_ok = stale_total_before <= 32'(cap_i) / 4 + 32'(cap_i) / 8 && !full;
        park_stale = stale_total_before;
        stale_total_before = stale_total;
        if (stale_total > stale_total_peak) stale_total_peak = stale_total;
      end else begin
        used_total_before = used_total_latest;
        used_total_latest = used_total;
      end

      // Fresh: set by a clear, and by a take that leaves the count at 0
      // with the issue of the cycle aside; cleared by any other take
      for (int s = 0; s < P; s++) begin
        if (clear) fresh[s] = 1'b1;
        else if (take_q && take_src_q == s) fresh[s] = kept_zero[s];
      end

      if (issue_grant && held_old[src] && !refill_old[src] && trickle) trickle_grants++;
      if (issue_grant && held_old[src] && refill_old[src]) refill_grants++;
      if (ph_i && epoch == EpochSlots - 1) begin
        if (trickle_cnt == 7) trickle = 1'b1;
        else if (issue_grant && held_old[src] && !refill_old[src]) trickle = 1'b0;
        trickle_cnt = (trickle_cnt + 1) % 8;
      end else if (issue_grant && held_old[src] && !refill_old[src]) begin
        trickle = 1'b0;
      end

      // One credit back for each take: set by the take, cleared by a grant
      for (int s = 0; s < P; s++) begin
        if (take_q && take_src_q == s) refill[s] = 1'b1;
        else if (issue_grant && src == s) refill[s] = 1'b0;
      end

      // Recent takes: halved at the end of every epoch, one more for each
      // take, and 0 while the source is not active. A source is active from
      // the cycle after a take or a zero count until the end of the next
      // window of WindowSlots, windows counted in slots from reset.
      for (int s = 0; s < P; s++) begin
        int unsigned kept;
        int next_slot;
        int window_start;
        kept = (ph_i && epoch == EpochSlots - 1) ? took[s] / 2 : took[s];
        if (take_q && take_src_q == s && kept != 127) kept++;
        if (seen_now[s]) last_seen[s] = int'(slot_count);
        next_slot = ph_i ? int'(slot_count) + 1 : int'(slot_count);
        window_start = next_slot - next_slot % int'(WindowSlots);
        if (last_seen[s] < 0 || last_seen[s] + int'(WindowSlots) < window_start) begin
          if (kept != 0 && count_old[s] != 0) took_clears++;
          kept = 0;
        end
        took[s] = kept;
      end
      if (ph_i && epoch == EpochSlots - 1) begin
        foreach (seen[s]) begin
          seen_older[s] = seen_old[s];
          seen_old[s] = seen_prev[s];
          seen_prev[s] = seen[s] || seen_now[s];
          seen[s] = 1'b0;
        end
      end else begin
        foreach (seen[s]) seen[s] = seen[s] || seen_now[s];
      end
      if (ph_i) epoch = (epoch + 1) % EpochSlots;
      if (ph_i) slot_count++;

      if (!ph_i) begin
        busy_q = outstanding != 0 || take_q;
      end else begin
        if (busy_q || outstanding != 0 || take_q) quiet = 0;
        else if (quiet != QuietSlots) quiet++;
        busy_q = 1'b0;
      end
      take_q = pace_i.take;
      take_src_q = 32'(pace_i.src);
      for (int l = 0; l < LANES; l++) ret_q[l] = 32'(ret_i[l]);
      ret_im_q = 32'(hold_im_i);

      // Choose the class in phase 0: class 0 strict, then the turn, with
      // the classes under the share first unless the turn's class is owed
      if (!ph_i) begin
        under_w = 1'b0;
        for (int c = 1; c < NUM_CLS; c++) under_w |= has_under[c];
        for (int c = 0; c < NUM_CLS; c++) avail[c] = under_w ? has_under[c] : any[c];
        more = wrr_used < ((weight_i[wrr_cls-1] == 0) ? 1 : 32'(weight_i[wrr_cls-1]));
        plain = turn_pick(any, more);
        share_cls = turn_pick(avail, more);
        debt_q = !any[0] && share_cls != plain && owed[plain] == OwedMax;
        swap_q = !any[0] && share_cls != plain && owed[plain] != OwedMax;
        pick_cls_q = any[0] ? 0 : swap_q ? share_cls : plain;
        plain_cls_q = plain;
        wrr_more_q = more;
        for (int c = 0; c < NUM_CLS; c++) begin
          cls_any_q[c] = any[c];
          cls_under_q[c] = has_under[c];
          cls_fair_q[c] = fair_now[c];
          cls_idx_q[c] = fair_now[c] ? ((fair_win[c] >= 0) ? fair_win[c] : 0)
                                     : ((win[c] >= 0) ? win[c] : 0);
        end
        holders = 0;
        foreach (hold[s]) holders += hold[s];
        hold_count_q = holders;
        park_room_q = holders + park_stale < 32'(cap_i[7:1]);
      end

      // Pointers, the turn, owed grants and the grant count of the class
      // The pointer moves past the source that the arbiter shows now.
      if (issue_grant) begin
        if (cls_fair_q[cls]) begin
          if (fair_win[cls] >= 0) fair_ptr[cls] = (32'(fair_win[cls]) + 1) % P;
        end else begin
          if (win[cls] >= 0) ptr[cls] = (32'(win[cls]) + 1) % P;
        end
        if (cls != 0) begin
          if (plain_cls_q == wrr_cls && wrr_more_q) begin
            wrr_used++;
          end else begin
            wrr_cls  = plain_cls_q;
            wrr_used = 1;
          end
        end
        fair_cnt[cls] = (fair_cnt[cls] + 1) % FairEvery;
        if (swap_q) begin
          owed[plain_cls_q]++;
          owed[cls]--;
        end
      end
      if (issue_park) park_ptr = (src + 1) % P;

      // Budgets, idle credit holders, tokens and the outstanding count
      if (topup_vld_i) begin
        for (int l = 0; l < LANES; l++) begin
          for (int c = 0; c < NUM_CLS; c++) begin
            budget[c][32'(topup_im_i)*LANES+l] += 32'(topup_i[l][c]);
          end
        end
      end
      if (issue_grant) budget[cls][src]--;
      for (int l = 0; l < LANES; l++) begin
        if (hold_clr_i[l]) hold[32'(hold_im_i)*LANES+l] = 1'b0;
      end
      if (issue_park) hold[src] = 1'b1;
      if (!ph_i) begin
        drained_q = pace_i.drain;
      end else begin
        earn = 32'(pace_i.level) <= EG_PACE_LOW || drained_q || pace_i.drain;
        tokens = tokens - 32'(issue_grant || issue_park) + 32'(earn);
        if (tokens > TokenMax) tokens = TokenMax;
        drained_q = 1'b0;
      end
      rise = outstanding + 32'(issue_grant || issue_park);
      fall = ret_sum_q + (ph_i ? 32'(freed_i) : 0);
      outstanding = (fall >= rise) ? 0 : rise - fall;
      ret_sum_q = 0;
      for (int l = 0; l < LANES; l++) ret_sum_q += 32'(ret_i[l]);
    end
  end

endmodule

bind msf_credit_out tb_issue_check #(
    .CFG     (CFG),
    .BUDGET_W(BUDGET_W),
    .pace_t  (pace_t)
) u_issue_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ph_i         (ph_i),
    .run_i        (run_i),
    .cap_i        (cap_i),
    .idle_limit_i (idle_limit_i),
    .weight_i     (weight_i),
    .share_i      (share_i),
    .park_en_i    (park_en_i),
    .freed_i      (freed_i),
    .stop_i       (stop_i),
    .pace_i       (pace_i),
    .topup_vld_i  (topup_vld_i),
    .topup_im_i   (topup_im_i),
    .topup_i      (topup_i),
    .hold_im_i    (hold_im_i),
    .hold_clr_i   (hold_clr_i),
    .ret_i        (ret_i),
    .grant_o      (grant_o),
    .grant_cls_o  (grant_cls_o),
    .grant_src_o  (grant_src_o),
    .park_o       (park_o),
    .park_src_o   (park_src_o),
    .outstanding_o(outstanding_o),
    .dut_share_i  (share_q),
    .dut_took_i   (took_q)
);
