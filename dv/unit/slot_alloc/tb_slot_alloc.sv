// Slot allocator unit test

module tb_slot_alloc
  import msf_pkg::*;
#(
    parameter cfg_t CFG = CFG_16
);

  localparam int K = CFG.k;
  localparam int M = CFG.m;
  localparam int N = CFG.n;
  localparam int P = N * K;
  localparam int DEPTH = CFG.vomq_depth;
  localparam int SLOTS = 1 << CFG.slot_w;
  localparam int START_SLOT = (SLOTS > 400) ? SLOTS - 200 : SLOTS / 2;
  localparam int FLOWS = K;  // destinations per OM
  localparam int MAX_ERRORS = 20;
  localparam int LONE_Q_MAX = 1;  // deepest VOMQ a lone flow falls back to
  localparam int FALLBACK_FLOWS = 3;  // reported flows a port needs for a fallback
  localparam int AGE_TICK = 16;  // decisions between age steps
  localparam int AGE_STEPS = 3;  // steps until a waiting pair is aged
  localparam int STRICT_BOUND = AGE_TICK * AGE_STEPS + K - 1;
  localparam int WEIGHTED_BOUND = AGE_TICK * AGE_STEPS + 3 * K - 1;
  localparam int HOSTILE_DEPTH = 6;  // VOMQ depth the feeders keep up
  localparam int unsigned SEED = 32'h5107_A110;

  typedef enum int {
    MODE_FIXED,
    MODE_RANDOM,
    MODE_PORTS,
    MODE_HOSTILE
  } mode_e;

  typedef struct {
    bit vld;
    int om;
    int cls;
    int q;
  } mgrant_t;

  typedef struct {
    string name;
    mode_e mode;
    int    slots;
    int    percent;      // below zero: random per slot, with random masks
    int    class_mask;
    int    om_mask;
    int    cells;
    int    flows;
    int    cls;
    int    weights;      // {class 3, class 2, class 1}, below zero: random
    int    reset_phase;  // slot phase of a reset after the run, below zero: none
  } phase_t;

  logic clk;
  logic rst_n;
  tb_t tb;
  logic [2:0][7:0] weight;
  cnt_rpt_t [P-1:0] cnt;
  grant_t [P-1:0] grant;
  logic [M-1:0][K-1:0][K-1:0][5:0] occ;
  logic [SLOT_W_MAX-1:0] occ_slot;

  msf_slot_alloc #(
      .CFG(CFG)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .tb_i      (tb),
      .weight_i  (weight),
      .cnt_i     (cnt),
      .grant_o   (grant),
      .occ_o     (occ),
      .occ_slot_o(occ_slot)
  );

  // Clock and time base
  initial clk = 1'b0;
  always #1 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb.slot <= SLOT_W_MAX'(START_SLOT);
      tb.ph   <= 1'b0;
    end else begin
      tb.ph <= ~tb.ph;
      if (tb.ph) tb.slot <= SLOT_W_MAX'((int'(tb.slot) + 1) % SLOTS);
    end
  end

  // Reference allocator state
  int occ_m[M][K][K];
  int rpt_cells[P][K][NUM_CLS];
  int rpt_flows[P][K][NUM_CLS];
  int rpt_step[P][K][NUM_CLS][HOLD_DEPTH+1];
  int rpt_step_cells[P][K][NUM_CLS];
  mgrant_t recent[P][ALLOC_INFLIGHT];
  int wrr_cls[P];
  int wrr_used[P];
  mgrant_t expect_grant[P];
  int age[P][NUM_CLS][K];
  int wait_m[P][NUM_CLS][K];
  int strict_pick[P];
  int weighted_pick[P];
  int strict_ptr[P];
  int weighted_ptr[P];
  int snap[M][K][K];
  int snap_slot;
  bit checking;
  grant_t grant_seen[P];
  logic [M-1:0][K-1:0][K-1:0][5:0] occ_seen;
  logic [SLOT_W_MAX-1:0] occ_slot_seen;

  // Port models
  int voq_cells[P][K][NUM_CLS][FLOWS];
  bit hold_vld[P][K][NUM_CLS][FLOWS];
  int release_slot[P][K][NUM_CLS][FLOWS];
  longint last_dep[P][K][NUM_CLS][FLOWS];
  int pick_ptr[P][K][NUM_CLS];

  // Statistics and rule coverage
  longint slot_abs;
  int errors;
  int grants;
  int held_grants;
  int limit_blocks;
  int tie_decisions;
  int cell_inflight_blocks;
  int flow_inflight_blocks;
  int second_flow_blocks;
  int fallback_grants;
  int fallback_at_start;
  int few_flow_blocks;
  int deep_lone_blocks;
  int served_arrivals;
  int strict_wins;
  int pointer_moves;
  int voids;
  int wrap_holds;
  int slot_wraps;
  int max_occ;
  int class_grants[NUM_CLS];
  int override_grants[2];
  int deep_override_grants[2];
  int max_wait[2];
  int victim_grants[4];
  int held_rule_grants;
  int follow_grants;
  int held_picks;

  // Schedule written out from the slot schedule table: port s of IM i
  // reaches CIM (s + t + (f xor i)) mod m, f = floor(t / k) mod m
  function automatic int cim_row(int i, int s, int t);
    return (s + t + (((t / K) % M) ^ i)) % M;
  endfunction

  // Clear the depth steps of every report
  function automatic void clear_steps();
    for (int u = 0; u < P; u++) begin
      for (int j = 0; j < K; j++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          rpt_step_cells[u][j][c] = 0;
          for (int st = 0; st <= HOLD_DEPTH; st++) rpt_step[u][j][c][st] = 0;
        end
      end
    end
  endfunction

  function automatic int wmod(int a, int b);
    return ((a % b) + b) % b;
  endfunction

  function automatic int next_cls(int c);
    return (c == 3) ? 1 : c + 1;
  endfunction

  function automatic int weight_of(int c);
    int w;
    w = int'(weight[c-1]);
    return (w == 0) ? 1 : w;
  endfunction

  // Clear the reference and the port models with loops, since an aggregate
  // default assignment is expanded element by element in the C++
  function automatic void model_reset();
    for (int r = 0; r < M; r++) begin
      for (int p = 0; p < K; p++) begin
        for (int j = 0; j < K; j++) begin
          occ_m[r][p][j] = 0;
          snap[r][p][j]  = 0;
        end
      end
    end
    for (int u = 0; u < P; u++) begin
      wrr_cls[u]  = 1;
      wrr_used[u] = 0;
      for (int h = 0; h < ALLOC_INFLIGHT; h++) recent[u][h] = '{vld: 1'b0, om: 0, cls: 0, q: 0};
      expect_grant[u] = '{vld: 1'b0, om: 0, cls: 0, q: 0};
      strict_pick[u] = -1;
      weighted_pick[u] = -1;
      strict_ptr[u] = 0;
      weighted_ptr[u] = 0;
      for (int j = 0; j < K; j++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          rpt_cells[u][j][c] = 0;
          rpt_flows[u][j][c] = 0;
          pick_ptr[u][j][c] = 0;
          age[u][c][j] = 0;
          wait_m[u][c][j] = 0;
          for (int d = 0; d < FLOWS; d++) begin
            voq_cells[u][j][c][d] = 0;
            hold_vld[u][j][c][d] = 1'b0;
            release_slot[u][j][c][d] = 0;
            last_dep[u][j][c][d] = -1;
          end
        end
      end
    end
    clear_steps();
    snap_slot = 0;
    checking  = 1'b0;
  endfunction

  // Decide logical slot t from the rules of the specification
  function automatic void model_decide(int t);
    bit served[M][K];

    // Serve before counting arrivals
    for (int r = 0; r < M; r++) begin
      for (int p = 0; p < K; p++) begin
        int j;
        j = com_to_om(p, t, K);
        served[r][p] = occ_m[r][p][j] > 0;
        if (served[r][p]) occ_m[r][p][j]--;
      end
    end

    for (int u = 0; u < P; u++) begin
      int i;
      int s;
      int r;
      int p;
      bit feasible[NUM_CLS][K];
      bit ready[NUM_CLS][K];
      bit lone[NUM_CLS][K];
      bit any[NUM_CLS];
      bit any_strict;
      bit fell_back;
      bit follow_only[NUM_CLS][K];
      bit one_om;
      int oms_with_cells;
      int port_flows;
      bit blocked;
      int cls;
      int best;
      int ties;
      int sp;
      int wp;
      bit override_hit;
      bit normal_strict;
      bit strict_stuck;
      bit weighted_stuck;
      mgrant_t g;
      i = u / N;
      s = u % N;
      r = cim_row(i, s, t);
      p = cim_to_out(i, t, K);
      blocked = 1'b0;

      // Feasible pairs after the grants in flight
      oms_with_cells = 0;
      for (int j = 0; j < K; j++) begin
        bit has;
        has = 1'b0;
        for (int c = 0; c < NUM_CLS; c++) has |= rpt_cells[u][j][c] > 0 || rpt_step_cells[u][j][c] > 0;
        if (has) oms_with_cells++;
      end
      one_om = oms_with_cells == 1;
      port_flows = 0;
      for (int c = 0; c < NUM_CLS; c++) begin
        for (int j = 0; j < K; j++) port_flows += rpt_flows[u][j][c];
      end
      any_strict = 1'b0;
      for (int c = 0; c < NUM_CLS; c++) begin
        any[c] = 1'b0;
        for (int j = 0; j < K; j++) begin
          int cells;
          int flows;
          int q;
          int step_flows;
          int step_cells;
          bit raw_flows_ok;
          bit held;
          int last_q;
          int all_cells;
          cells = rpt_cells[u][j][c];
          flows = rpt_flows[u][j][c];
          q = occ_m[r][p][j];
          step_flows = (q >= 1 && q <= HOLD_DEPTH) ? rpt_step[u][j][c][q] : 0;
          step_cells = rpt_step_cells[u][j][c];
          last_q = 0;
          all_cells = rpt_cells[u][j][c] + rpt_step_cells[u][j][c];
          for (int h = ALLOC_INFLIGHT - 1; h >= 0; h--) begin
            if (recent[u][h].vld && recent[u][h].om == j && recent[u][h].cls == c) begin
              cells--;
              step_cells--;
              all_cells--;
              last_q = recent[u][h].q;
              if (recent[u][h].q > 0) begin
                flows--;
                step_flows--;
              end
            end
          end
          ready[c][j] = cells > 0 && flows > 0;
          held = step_flows > 0 && step_cells > 0;
          // At a port with one OM, the flow of the latest grant in flight
          // may follow at its q or deeper
          follow_only[c][j] = !held && one_om && last_q >= 1 && q >= last_q && q <= HOLD_DEPTH &&
                              all_cells > 0;
          if (follow_only[c][j]) held = 1'b1;
          feasible[c][j] = (ready[c][j] && q < DEPTH && (q == 0 || flows >= 2)) || held;
          lone[c][j] = ready[c][j] && q <= LONE_Q_MAX && port_flows >= FALLBACK_FLOWS;
          any_strict |= feasible[c][j];
          if (rpt_cells[u][j][c] > 0 && cells <= 0) cell_inflight_blocks++;
          raw_flows_ok = rpt_flows[u][j][c] > 0 && (q == 0 || rpt_flows[u][j][c] >= 2);
          if (cells > 0 && q < DEPTH && raw_flows_ok && !feasible[c][j]) flow_inflight_blocks++;
          if (cells > 0 && flows == 1 && q > 0 && q < DEPTH) second_flow_blocks++;
          if (cells > 0 && flows > 1 && q >= DEPTH) blocked = 1'b1;
        end
      end
      if (blocked) limit_blocks++;

      // Without a pair under the second-flow rule, fall back to lone flows
      // in shallow VOMQs
      fell_back = 1'b0;
      if (!any_strict) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          for (int j = 0; j < K; j++) begin
            if (ready[c][j] && !lone[c][j]) begin
              if (port_flows < FALLBACK_FLOWS) few_flow_blocks++;
              else deep_lone_blocks++;
            end
            feasible[c][j] = lone[c][j];
            fell_back |= lone[c][j];
          end
        end
      end
      // Let a designated pair with room take the slot, a weighted one only
      // when class 0 has no feasible pair
      sp = strict_pick[u];
      wp = weighted_pick[u];
      strict_stuck = sp >= 0 && ready[0][sp] && occ_m[r][p][sp] >= DEPTH;
      weighted_stuck = wp >= 0 && ready[1+wp/K][wp%K] && occ_m[r][p][wp%K] >= DEPTH;
      normal_strict = 1'b0;
      for (int j = 0; j < K; j++) normal_strict |= feasible[0][j];
      override_hit = 1'b0;
      if (sp >= 0 && ready[0][sp] && occ_m[r][p][sp] < DEPTH) begin
        override_hit = 1'b1;
        for (int c = 0; c < NUM_CLS; c++) begin
          for (int j = 0; j < K; j++) feasible[c][j] = c == 0 && j == sp;
        end
      end else if (wp >= 0 && !normal_strict && ready[1+wp/K][wp%K] &&
                   occ_m[r][p][wp%K] < DEPTH) begin
        override_hit = 1'b1;
        for (int c = 0; c < NUM_CLS; c++) begin
          for (int j = 0; j < K; j++) feasible[c][j] = c == 1 + wp / K && j == wp % K;
        end
      end
      if (override_hit) fell_back = 1'b0;

      for (int c = 0; c < NUM_CLS; c++) begin
        for (int j = 0; j < K; j++) any[c] |= feasible[c][j];
      end

      // Pick the class
      cls = -1;
      if (any[0]) begin
        cls = 0;
        if (any[1] || any[2] || any[3]) strict_wins++;
      end else begin
        int c;
        c = wrr_cls[u];
        for (int n = 0; n < 3; n++) begin
          if (cls < 0 && any[c]) cls = c;
          c = next_cls(c);
        end
      end

      // Shortest VOMQ, ties to the shortest VOMQ wait
      g = '{vld: 1'b0, om: 0, cls: 0, q: 0};
      if (cls >= 0) begin
        best = -1;
        ties = 0;
        for (int j = 0; j < K; j++) begin
          if (!feasible[cls][j]) continue;
          if (best < 0 || occ_m[r][p][j] < occ_m[r][p][best]) begin
            best = j;
            ties = 1;
          end else if (occ_m[r][p][j] == occ_m[r][p][best]) begin
            ties++;
            if (vomq_wait(i, j, K) < vomq_wait(i, best, K)) best = j;
          end
        end
        if (ties > 1) tie_decisions++;
        if (best == com_to_om(p, t, K) && served[r][p]) served_arrivals++;
        g = '{vld: 1'b1, om: best, cls: cls, q: occ_m[r][p][best]};
        occ_m[r][p][best]++;
        if (occ_m[r][p][best] > max_occ) max_occ = occ_m[r][p][best];
        if (cls != 0) begin
          int used;
          used = ((cls == wrr_cls[u]) ? wrr_used[u] : 0) + 1;
          if (used >= weight_of(cls)) begin
            wrr_cls[u]  = next_cls(cls);
            wrr_used[u] = 0;
            pointer_moves++;
          end else begin
            wrr_cls[u]  = cls;
            wrr_used[u] = used;
          end
        end
        grants++;
        if (fell_back) fallback_grants++;
        class_grants[cls]++;
        if (g.q > 0) held_grants++;
        if (g.q > 0 && g.q <= HOLD_DEPTH && rpt_step[u][best][cls][g.q] > 0) held_rule_grants++;
        if (follow_only[cls][best] && !override_hit) follow_grants++;
        if (override_hit) begin
          override_grants[cls==0?0 : 1]++;
          if (g.q >= 2) deep_override_grants[cls==0?0 : 1]++;
        end
        if (victim_of(u, best, cls) >= 0) victim_grants[victim_of(u, best, cls)]++;
      end
      age_pairs(u, t, ready, g, strict_stuck, weighted_stuck);
      for (int h = ALLOC_INFLIGHT - 1; h > 0; h--) recent[u][h] = recent[u][h-1];
      recent[u][0] = g;
      expect_grant[u] = g;
    end

    snap = occ_m;
    snap_slot = t;
  endfunction

  // Lone flows of the hostile phase, all at ports of IM 0
  function automatic int victim_of(int u, int j, int c);
    if (u == 1 && j == 1 && c == 1) return 0;
    if (u == 2 && j == 1 && c == 0) return 1;
    if (u == 2 && j == 2 && c == 3) return 2;
    if (u == 3 && j == 2 && c == 2) return 3;
    return -1;
  endfunction

  // Hostile reports for logical slot t. Feeders with three flows in class 0
  // keep the VOMQs of OMs 1 and 2 about HOSTILE_DEPTH deep, so the lone
  // flows never find one with fewer than two cells. Port 3 also has a
  // class 0 pair for OM k - 1 in about half of the slots.
  function automatic void hostile_report(int t);
    for (int u = 0; u < P; u++) begin
      int r;
      int p;
      r = cim_row(u / N, u % N, t);
      p = cim_to_out(u / N, t, K);
      for (int j = 0; j < K; j++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          bit victim;
          bit feed;
          victim = victim_of(u, j, c) >= 0;
          feed = (u == 0 || u >= N) && c == 0 && (j == 1 || j == 2) &&
                 occ_m[r][p][j] < HOSTILE_DEPTH;
          if (u == 3 && j == K - 1 && c == 0) feed = $urandom_range(1) == 1;
          rpt_cells[u][j][c] = (victim || feed) ? 3 : 0;
          rpt_flows[u][j][c] = victim ? 1 : feed ? 3 : 0;
        end
      end
    end
    clear_steps();
  endfunction

  // Age the waiting pairs, check the bound and designate the aged pairs
  function automatic void age_pairs(int u, int t, bit ready[NUM_CLS][K], mgrant_t g,
                                    bit strict_stuck, bit weighted_stuck);
    bit tick;
    tick = t % AGE_TICK == 0;
    for (int c = 0; c < NUM_CLS; c++) begin
      for (int j = 0; j < K; j++) begin
        bit excluded;
        if (!ready[c][j] || (g.vld && g.om == j && g.cls == c)) begin
          age[u][c][j] = 0;
          wait_m[u][c][j] = 0;
          continue;
        end
        if (tick && age[u][c][j] < AGE_STEPS) age[u][c][j]++;
        excluded = (c == 0) ? strict_stuck : (weighted_stuck || (g.vld && g.cls == 0));
        if (!excluded) wait_m[u][c][j]++;
        if (wait_m[u][c][j] > max_wait[c==0?0 : 1]) max_wait[c==0?0 : 1] = wait_m[u][c][j];
        if (wait_m[u][c][j] > ((c == 0) ? STRICT_BOUND : WEIGHTED_BOUND)) begin
          error($sformatf(
                "slot %0d port %0d pair (%0d,%0d) waited %0d decisions", t, u, j, c, wait_m[u][c][j]
                ));
        end
      end
    end

    // Keep a designated pair while it is aged, else take the next aged pair
    if (strict_pick[u] < 0 || age[u][0][strict_pick[u]] != AGE_STEPS) begin
      strict_pick[u] = -1;
      for (int n = 0; n < K; n++) begin
        int x;
        x = (strict_ptr[u] + n) % K;
        if (strict_pick[u] < 0 && age[u][0][x] == AGE_STEPS) strict_pick[u] = x;
      end
      if (strict_pick[u] >= 0) strict_ptr[u] = (strict_pick[u] + 1) % K;
    end
    if (weighted_pick[u] < 0 || age[u][1+weighted_pick[u]/K][weighted_pick[u]%K] != AGE_STEPS) begin
      weighted_pick[u] = -1;
      for (int n = 0; n < 3 * K; n++) begin
        int x;
        x = (weighted_ptr[u] + n) % (3 * K);
        if (weighted_pick[u] < 0 && age[u][1+x/K][x%K] == AGE_STEPS) weighted_pick[u] = x;
      end
      if (weighted_pick[u] >= 0) weighted_ptr[u] = (weighted_pick[u] + 1) % (3 * K);
    end
  endfunction

  function automatic void error(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %s", msg);
    if (errors > MAX_ERRORS) $fatal(1, "FAIL tb_slot_alloc: too many mismatches");
  endfunction

  // Compare the grant bus and the occupancy with the reference
  function automatic void check_outputs();
    for (int u = 0; u < P; u++) begin
      bit bad;
      bad = grant[u].vld != expect_grant[u].vld;
      if (expect_grant[u].vld) begin
        bad |= int'(grant[u].om) != expect_grant[u].om;
        bad |= int'(grant[u].cls) != expect_grant[u].cls;
        bad |= int'(grant[u].q) != expect_grant[u].q;
      end
      if (bad) begin
        error($sformatf(
              "slot %0d port %0d: grant vld %0d om %0d cls %0d q %0d, expected %0d %0d %0d %0d",
              snap_slot,
              u,
              grant[u].vld,
              grant[u].om,
              grant[u].cls,
              grant[u].q,
              expect_grant[u].vld,
              expect_grant[u].om,
              expect_grant[u].cls,
              expect_grant[u].q
              ));
      end
    end
    if (int'(occ_slot) != snap_slot) begin
      error($sformatf("occupancy slot %0d, expected %0d", occ_slot, snap_slot));
    end
    for (int r = 0; r < M; r++) begin
      for (int p = 0; p < K; p++) begin
        for (int j = 0; j < K; j++) begin
          if (int'(occ[r][p][j]) != snap[r][p][j]) begin
            error($sformatf(
                  "slot %0d VOMQ(%0d,%0d,%0d): occupancy %0d, expected %0d",
                  snap_slot,
                  r,
                  p,
                  j,
                  occ[r][p][j],
                  snap[r][p][j]
                  ));
          end
        end
      end
    end
  endfunction

  // Check that the outputs hold for the second cycle of the slot
  function automatic void check_stable();
    for (int u = 0; u < P; u++) begin
      if (grant[u] != grant_seen[u]) error($sformatf("port %0d: grant changed within a slot", u));
    end
    if (occ != occ_seen || occ_slot != occ_slot_seen) error("occupancy changed within a slot");
  endfunction

  // Held when the release slot lies ahead of slot x, modulo the slot counter
  function automatic bit held_at(int u, int j, int c, int d, int x);
    int ahead;
    if (!hold_vld[u][j][c][d]) return 1'b0;
    ahead = wmod(release_slot[u][j][c][d] - x, SLOTS);
    return ahead != 0 && ahead < SLOTS / 2;
  endfunction

  // Least VOMQ occupancy that a held flow may enter at slot x: its last
  // cell leaves ahead when x + k q > L, with L one before the release slot
  function automatic int least_step(int u, int j, int c, int d, int x);
    int ahead;
    ahead = wmod(release_slot[u][j][c][d] - x, SLOTS);
    return (ahead - 1) / K + 1;
  endfunction

  // Launchable counts of the port models for logical slot x
  function automatic void port_report(int x);
    for (int u = 0; u < P; u++) begin
      for (int j = 0; j < K; j++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          int cells;
          int flows;
          int step_flows[HOLD_DEPTH+1];
          int step_cells;
          cells = 0;
          flows = 0;
          step_flows = '{default: 0};
          step_cells = 0;
          for (int d = 0; d < FLOWS; d++) begin
            if (voq_cells[u][j][c][d] > 0 && !held_at(u, j, c, d, x)) begin
              cells += voq_cells[u][j][c][d];
              flows++;
            end else if (voq_cells[u][j][c][d] > 0) begin
              int least;
              least = least_step(u, j, c, d, x);
              for (int st = least; st <= HOLD_DEPTH; st++) step_flows[st]++;
              if (least <= HOLD_DEPTH) step_cells += voq_cells[u][j][c][d];
            end
          end
          rpt_cells[u][j][c] = (cells > 3) ? 3 : cells;
          rpt_flows[u][j][c] = (flows > 3) ? 3 : flows;
          for (int st = 1; st <= HOLD_DEPTH; st++) begin
            rpt_step[u][j][c][st] = (step_flows[st] > 3) ? 3 : step_flows[st];
          end
          rpt_step_cells[u][j][c] = (step_cells > 3) ? 3 : step_cells;
        end
      end
    end
  endfunction

  // Grants reach the port models, which launch a cell or a void
  function automatic void port_take_grants(int t);
    for (int u = 0; u < P; u++) begin
      int j;
      int c;
      int q;
      int chosen;
      longint dep;
      if (!grant[u].vld) continue;
      j = int'(grant[u].om);
      c = int'(grant[u].cls);
      q = int'(grant[u].q);
      chosen = -1;
      for (int n = 0; n < FLOWS; n++) begin
        int d;
        d = (pick_ptr[u][j][c] + n) % FLOWS;
        if (chosen < 0 && voq_cells[u][j][c][d] > 0 && (!held_at(u, j, c, d, t) ||
            (q >= 1 && q <= HOLD_DEPTH && least_step(u, j, c, d, t) <= q))) begin
          chosen = d;
        end
      end
      if (chosen < 0) begin
        voids++;
        continue;
      end
      if (held_at(u, j, c, chosen, t)) held_picks++;
      pick_ptr[u][j][c] = (chosen + 1) % FLOWS;
      voq_cells[u][j][c][chosen]--;
      hold_vld[u][j][c][chosen] = 1'b1;
      release_slot[u][j][c][chosen] = (t + 1 + K * q) % SLOTS;
      if (release_slot[u][j][c][chosen] < t) wrap_holds++;
      dep = slot_abs + longint'(int'(GRANT_LEAD) + int'(vomq_wait(u / N, j, K)) + K * q);
      if (dep <= last_dep[u][j][c][chosen]) begin
        error($sformatf(
              "port %0d flow (%0d,%0d,%0d) leaves in %0d after %0d",
              u,
              j,
              c,
              chosen,
              dep,
              last_dep[u][j][c][chosen]
              ));
      end
      last_dep[u][j][c][chosen] = dep;
    end
  endfunction

  // Random arrivals at the port models
  function automatic void port_arrivals(int percent, int class_mask);
    for (int u = 0; u < P; u++) begin
      if (int'($urandom_range(99)) < percent) begin
        int c;
        int j;
        int d;
        c = int'($urandom_range(NUM_CLS - 1));
        j = int'($urandom_range(K - 1));
        d = int'($urandom_range(FLOWS - 1));
        if (class_mask[c]) voq_cells[u][j][c][d]++;
      end
    end
  endfunction

  // Random reports that no launch follows
  function automatic void random_report(int percent, int class_mask, int om_mask);
    for (int u = 0; u < P; u++) begin
      for (int j = 0; j < K; j++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          bit on;
          on = class_mask[c] && om_mask[j] && int'($urandom_range(99)) < percent;
          rpt_cells[u][j][c] = on ? int'($urandom_range(3)) : 0;
          rpt_flows[u][j][c] = on ? int'($urandom_range(3)) : 0;
        end
      end
    end
    clear_steps();
  endfunction

  function automatic void fixed_report(int cells, int flows, int cls, int om_mask);
    for (int u = 0; u < P; u++) begin
      for (int j = 0; j < K; j++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          rpt_cells[u][j][c] = (c == cls && om_mask[j]) ? cells : 0;
          rpt_flows[u][j][c] = (c == cls && om_mask[j]) ? flows : 0;
        end
      end
    end
    clear_steps();
  endfunction

  // Drive the report, with noise in the entries of OMs beyond k if asked
  function automatic void drive_report(bit noise);
    cnt = '0;
    for (int u = 0; u < P; u++) begin
      for (int j = 0; j < MAX_K; j++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          if (j < K) begin
            cnt[u][j][c].cells = 2'(rpt_cells[u][j][c]);
            cnt[u][j][c].flows = 2'(rpt_flows[u][j][c]);
            for (int st = 1; st <= HOLD_DEPTH; st++) begin
              cnt[u][j][c].step_flows[st] = 2'(rpt_step[u][j][c][st]);
            end
            cnt[u][j][c].step_cells = 2'(rpt_step_cells[u][j][c]);
          end else if (noise) begin
            cnt[u][j][c] = lcnt_t'($urandom_range(15));
          end
        end
      end
    end
  endfunction

  // One slot: check, decide, then drive the next report
  task automatic run_slot(phase_t ph);
    int y;
    int percent;
    int class_mask;
    int om_mask;
    @(negedge clk);
    if (tb.ph) @(negedge clk);
    y = int'(tb.slot);
    if (y == 0) slot_wraps++;
    for (int u = 0; u < P; u++) grant_seen[u] = grant[u];
    occ_seen = occ;
    occ_slot_seen = occ_slot;
    if (checking) check_outputs();
    checking = 1'b1;

    // Change the weights only here, because the allocator reads them in the
    // second cycle of the slot whose decision the model makes now
    weight   = 24'(ph.weights);
    model_decide((y + ALLOC_AHEAD) % SLOTS);
    percent = ph.percent;
    class_mask = ph.class_mask;
    om_mask = ph.om_mask;
    if (percent < 0) begin
      percent = int'($urandom_range(10, 90));
      class_mask = int'($urandom_range(1, 15));
      om_mask = int'($urandom_range(1, 255));
    end
    case (ph.mode)
      MODE_FIXED:   fixed_report(ph.cells, ph.flows, ph.cls, om_mask);
      MODE_RANDOM:  random_report(percent, class_mask, om_mask);
      MODE_HOSTILE: hostile_report((y + RPT_AHEAD) % SLOTS);
      default: begin
        port_report((y + RPT_AHEAD) % SLOTS);
        port_take_grants((y + GRANT_LEAD) % SLOTS);
        port_arrivals(percent, class_mask);
      end
    endcase
    drive_report(ph.mode == MODE_RANDOM);
    slot_abs++;
    @(negedge clk);
    check_stable();
  endtask

  // Reset in the given phase of a slot, then restart the reference
  task automatic apply_reset(bit phase);
    @(negedge clk);
    if (tb.ph != phase) @(negedge clk);
    rst_n = 1'b0;
    cnt   = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic phase_t phase(string name, mode_e mode, int slots, int percent, int class_mask,
                                   int om_mask, int cells, int flows, int cls, int weights,
                                   int reset_phase);
    phase_t ph;
    ph.name = name;
    ph.mode = mode;
    ph.slots = slots;
    ph.percent = percent;
    ph.class_mask = class_mask;
    ph.om_mask = om_mask;
    ph.cells = cells;
    ph.flows = flows;
    ph.cls = cls;
    ph.weights = weights;
    ph.reset_phase = reset_phase;
    return ph;
  endfunction

  // Test phases in order
  function automatic phase_t phase_of(int index);
    case (index)
      0: return phase("ties", MODE_FIXED, 60, 0, 0, 'hff, 1, 1, 1, 'h010101, -1);
      1: return phase("one cell", MODE_FIXED, 40, 0, 0, 'h02, 1, 1, 2, 'h010101, -1);
      2: return phase("one flow", MODE_FIXED, 80, 0, 0, 'h05, 3, 1, 3, 'h010101, -1);
      3: return phase("two flows", MODE_FIXED, 80, 0, 0, 'h05, 3, 2, 3, 'h010101, -1);
      4: return phase("limit", MODE_FIXED, 400, 0, 0, 'h01, 3, 3, 0, 'h010101, -1);
      5: return phase("drain", MODE_FIXED, 300, 0, 0, 'h00, 0, 0, 0, 'h010101, -1);
      6: return phase("weights 1/2/4", MODE_RANDOM, 400, 30, 'he, 'hff, 0, 0, 0, 'h040201, -1);
      7: return phase("weights 0/3/1", MODE_RANDOM, 400, 20, 'hf, 'hff, 0, 0, 0, 'h010300, -1);
      8: return phase("hold-down", MODE_PORTS, 2600, 95, 'hf, 'hff, 0, 0, 0, 'h030102, -1);
      9, 10, 11, 12: return phase("random", MODE_RANDOM, 250, -1, 0, 0, 0, 0, 0, -1, -1);
      13: return phase("before reset", MODE_RANDOM, 150, 60, 'hf, 'hff, 0, 0, 0, 'h020301, 0);
      14: return phase("after reset", MODE_RANDOM, 300, 60, 'hf, 'hff, 0, 0, 0, 'h020301, -1);
      15: return phase("before reset", MODE_RANDOM, 150, 60, 'hf, 'hff, 0, 0, 0, 'h020301, 1);
      16: return phase("after reset", MODE_RANDOM, 300, 60, 'hf, 'hff, 0, 0, 0, 'h020301, -1);
      17: return phase("weights 128/1/255", MODE_RANDOM, 600, 40, 'he, 'hff, 0, 0, 0, 'hff0180, -1);
      18: return phase("drain", MODE_FIXED, 300, 0, 0, 'h00, 0, 0, 0, 'h010101, -1);
      19: return phase("lone flows", MODE_FIXED, 120, 0, 0, 'h0b, 3, 1, 2, 'h010101, -1);
      20: return phase("hostile", MODE_HOSTILE, 1200, 0, 0, 0, 0, 0, 0, 'h010203, -1);
      21: return phase("drain", MODE_FIXED, 300, 0, 0, 'h00, 0, 0, 0, 'h010101, -1);
      22: return phase("held flows", MODE_PORTS, 2000, 20, 'h3, 'hff, 0, 0, 0, 'h010101, -1);
      default: return phase("", MODE_FIXED, 0, 0, 0, 0, 0, 0, 0, -1, -1);
    endcase
  endfunction

  localparam int NUM_PHASES = 23;

  // Rules that a phase must have reached by its end
  function automatic void require_after(int index);
    string missing;
    missing = "";
    case (index)
      0: if (tie_decisions == 0) missing = "no tie was decided";
      1: if (cell_inflight_blocks == 0) missing = "no pair was blocked by a cell in flight";
      2: begin
        if (second_flow_blocks == 0) missing = "the second-flow rule never blocked a pair";
        if (few_flow_blocks == 0) missing = "no lone flow was kept out for want of other flows";
        if (fallback_grants != fallback_at_start) begin
          missing = "a port with two flows fell back to a lone flow";
        end
      end
      3: if (flow_inflight_blocks == 0) missing = "no pair was blocked by a held flow in flight";
      4: if (limit_blocks == 0 || max_occ != DEPTH) missing = "limit not reached";
      5: begin
        for (int r = 0; r < M; r++) begin
          for (int p = 0; p < K; p++) begin
            for (int j = 0; j < K; j++) begin
              if (snap[r][p][j] != 0) missing = "a VOMQ did not drain";
            end
          end
        end
      end
      6: if (pointer_moves == 0) missing = "the class pointer never moved";
      7: if (strict_wins == 0) missing = "class 0 never won over another class";
      8: begin
        if (wrap_holds == 0) missing = "no hold spanned the slot counter wrap";
        if (voids == 0) missing = "no grant found its port without a cell";
      end
      12: if (served_arrivals == 0) missing = "no cell entered a VOMQ in its own service slot";
      16: if (slot_wraps < 2) missing = "the slot counter did not wrap after each reset";
      19: begin
        if (fallback_grants == 0) missing = "no lone flow fell back to a shallow VOMQ";
        if (deep_lone_blocks == 0) missing = "no lone flow was kept out of a deeper VOMQ";
      end
      20: begin
        for (int v = 0; v < 4; v++) begin
          if (victim_grants[v] < 10)
            missing = $sformatf("lone flow %0d granted %0d times", v, victim_grants[v]);
        end
        if (deep_override_grants[0] == 0 || deep_override_grants[1] == 0) begin
          missing = "no override grant of each group into a VOMQ of two cells or more";
        end
      end
      22: begin
        if (held_rule_grants == 0) missing = "no grant under the held-flow rule";
        if (held_picks == 0) missing = "no port followed a held flow into a short VOMQ";
      end
      default: ;
    endcase
    if (missing != "") $fatal(1, "FAIL tb_slot_alloc: %s", missing);
  endfunction

  function automatic void report_phase(string name, int slots_run);
    $display("tb_slot_alloc: %s done after %0d slots: grants %0d (held %0d), ties %0d, limit %0d",
             name, slots_run, grants, held_grants, tie_decisions, limit_blocks);
    $display(
        "tb_slot_alloc:   in flight %0d/%0d, second flow %0d, fallback %0d (kept out %0d few flows, %0d deep), served arrivals %0d, strict %0d, voids %0d, wrapped holds %0d, max occupancy %0d, classes %0d/%0d/%0d/%0d",
        cell_inflight_blocks, flow_inflight_blocks, second_flow_blocks, fallback_grants,
        few_flow_blocks, deep_lone_blocks, served_arrivals, strict_wins, voids, wrap_holds,
        max_occ, class_grants[0], class_grants[1], class_grants[2], class_grants[3]);
    $display(
        "tb_slot_alloc:   override grants %0d/%0d (%0d/%0d into two cells or more), longest wait %0d/%0d of %0d/%0d, lone flows granted %0d/%0d/%0d/%0d",
        override_grants[0], override_grants[1], deep_override_grants[0], deep_override_grants[1],
        max_wait[0], max_wait[1], STRICT_BOUND, WEIGHTED_BOUND, victim_grants[0], victim_grants[1],
        victim_grants[2], victim_grants[3]);
    $display("tb_slot_alloc:   held-flow rule grants %0d (%0d by the in-flight follow), held flows picked by the ports %0d",
             held_rule_grants, follow_grants, held_picks);
    if (errors != 0) $fatal(1, "FAIL tb_slot_alloc: %0d mismatches in %s", errors, name);
  endfunction

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    weight = {8'd1, 8'd1, 8'd1};
    cnt = '0;
    model_reset();
    slot_abs = 0;
    errors = 0;
    grants = 0;
    held_grants = 0;
    limit_blocks = 0;
    tie_decisions = 0;
    cell_inflight_blocks = 0;
    flow_inflight_blocks = 0;
    second_flow_blocks = 0;
    fallback_grants = 0;
    few_flow_blocks = 0;
    deep_lone_blocks = 0;
    served_arrivals = 0;
    strict_wins = 0;
    pointer_moves = 0;
    voids = 0;
    wrap_holds = 0;
    slot_wraps = 0;
    max_occ = 0;
    class_grants = '{default: 0};
    override_grants = '{default: 0};
    deep_override_grants = '{default: 0};
    max_wait = '{default: 0};
    victim_grants = '{default: 0};
    held_rule_grants = 0;
    follow_grants = 0;
    held_picks = 0;
    $display("tb_slot_alloc: seed 0x%08h, %0d ports, k = %0d, slot counter starts at %0d", SEED, P,
             K, START_SLOT);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Run every phase through the one slot task
    for (int index = 0; index < NUM_PHASES; index++) begin
      phase_t ph;
      ph = phase_of(index);
      if (ph.weights < 0) begin
        ph.weights = int'({8'($urandom_range(7)), 8'($urandom_range(7)), 8'($urandom_range(7))});
      end
      fallback_at_start = fallback_grants;
      if (ph.mode == MODE_HOSTILE) victim_grants = '{default: 0};
      for (int n = 0; n < ph.slots; n++) run_slot(ph);
      report_phase(ph.name, ph.slots);
      require_after(index);
      if (ph.reset_phase >= 0) begin
        apply_reset(ph.reset_phase[0]);
        $display("tb_slot_alloc: reset in phase %0d of a slot", ph.reset_phase);
      end
    end

    $display("PASS tb_slot_alloc: %0d slots, %0d grants checked with their q and the occupancy",
             slot_abs, grants);
    $finish;
  end

endmodule
