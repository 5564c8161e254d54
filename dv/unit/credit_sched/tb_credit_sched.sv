// Credit scheduler testbench

module tb_credit_sched;
  import msf_pkg::*;

  localparam cfg_t CFG = CFG_64;
  localparam int unsigned JIdx = 2;
  localparam int unsigned N = CFG.n;
  localparam int unsigned K = CFG.k;
  localparam int unsigned P = N * K;
  localparam int unsigned CellLat = 10;
  localparam int unsigned ReqGroups = 10;  // REQ 0-3, RET 0-3, IUSE, IRET
  localparam int unsigned CrdGroups = 5;  // GRANT 0-3, PARK
  localparam int unsigned Halves = 2;
  localparam int unsigned DeltaMax = 15;

  // Word faults a test can place on a lane
  typedef enum int {
    F_NONE,
    F_ONE_BIT,
    F_TWO_BITS,
    F_SRC,
    F_STATE,
    F_GROUP,
    F_UNUSED,
    F_EPOCH,
    F_ZERO,
    F_GROUP0_DELTA,
    F_ABS_NONE,
    F_CLASH,
    F_SUM
  } fault_e;

  logic                   clk;
  logic                   rst_n;
  logic                   armed = 1'b0;  // monitors wait for the first reset
  tb_t                    tb;
  cfg_regs_t              cfg;
  logic           [  7:0] share;
  req_word_t      [N-1:0] req;
  crd_word_t      [N-1:0] crd;
  om_out_status_t [N-1:0] status;
  eg_pace_t       [N-1:0] pace;
  logic           [  3:0] plane_err;
  logic           [  3:0] plane_corr;

  msf_credit_sched #(
      .CFG(CFG)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .om_idx_i    (MOD_W'(JIdx)),
      .tb_i        (tb),
      .cfg_i       (cfg),
      .share_i     (share),
      .req_i       (req),
      .crd_o       (crd),
      .status_i    (status),
      .pace_i      (pace),
      .plane_err_o (plane_err),
      .plane_corr_o(plane_corr)
  );

  // Store read-after-write cases of one lane at every k
  logic [2:0] lane_store_done;

  tb_lane_store_case #(
      .CFG  (CFG_PROOF),
      .J_IDX(1),
      .SEED (11)
  ) u_lane_store_k2 (
      .done_o(lane_store_done[0])
  );

  tb_lane_store_case #(
      .CFG  (CFG_16),
      .J_IDX(3),
      .SEED (12)
  ) u_lane_store_k4 (
      .done_o(lane_store_done[1])
  );

  tb_lane_store_case #(
      .CFG  (CFG_64),
      .J_IDX(JIdx),
      .SEED (13)
  ) u_lane_store_k8 (
      .done_o(lane_store_done[2])
  );

  // Start the clock once reset has reached every flop
  initial begin
    clk = 1'b0;
    #20;
    forever #5 clk = ~clk;
  end

  // Deterministic random numbers
  logic [63:0] rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state[31:0] % range);
  endfunction

  // Time base
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb <= '0;
    end else begin
      tb.ph <= !tb.ph;
      if (tb.ph) tb.slot <= tb.slot + 1'b1;
    end
  end

  // Tree arbiter against the scan arbiter
  // Both see the same random requests and advances, so their picks must match
  // every cycle. Sparse requests exercise the wrap below the pointer.
  localparam int unsigned ArbSizes = 2;
  localparam int unsigned ArbN[ArbSizes] = '{P, 5};

  logic [63:0] arb_rng_q = 64'h2545_F491_4F6C_DD1D;
  int unsigned arb_checks = 0;
  int unsigned arb_wraps = 0;

  for (genvar z = 0; z < ArbSizes; z++) begin : g_arb_chk
    localparam int unsigned AN = ArbN[z];
    localparam int unsigned AW = AN > 1 ? $clog2(AN) : 1;
    logic [AN-1:0] req;
    logic adv;
    logic [AN-1:0] gnt_dut;
    logic [AW-1:0] idx_dut;
    logic vld_dut;
    logic [AW-1:0] ref_ptr_q = '0;
    logic [AW-1:0] idx_last_q = '0;

    always_comb begin
      logic [63:0] bits;
      bits = arb_rng_q ^ (arb_rng_q >> (7 * z + 3));
      req  = AN'(bits) & AN'(bits >> 17) & AN'(bits >> 29);
      adv  = bits[61];
    end

    msf_rr_arb #(
        .N(AN)
    ) u_arb (
        .clk_i (clk),
        .rst_ni(rst_n),
        .req_i (req),
        .adv_i (adv),
        .gnt_o (gnt_dut),
        .idx_o (idx_dut),
        .vld_o (vld_dut)
    );

    // Compare with a scan from the pointer, wrapping once
    always @(posedge clk) begin
      if (!rst_n) begin
        ref_ptr_q <= '0;
      end else if (armed) begin
        int want;
        want = -1;
        for (int step = 0; step < AN && want < 0; step++) begin
          int at;
          at = (int'(ref_ptr_q) + step) % AN;
          if (req[at]) want = at;
        end
        if (vld_dut != (want >= 0) || (want >= 0 && (idx_dut != AW'(want) || gnt_dut != AN'(1) << want))
            || (want < 0 && gnt_dut != '0)) begin
          $fatal(1, "arbiter of %0d: picks %0d (valid %0b), reference picks %0d", AN, idx_dut,
                 vld_dut, want);
        end
        arb_checks++;
        if (want >= 0 && adv) begin
          ref_ptr_q <= AW'((want + 1) % AN);
          if (AW'(want) < idx_last_q) arb_wraps++;
          idx_last_q <= AW'(want);
        end
      end
    end
  end

  function automatic logic [63:0] xorshift(input logic [63:0] state);
    logic [63:0] next;
    next = state ^ (state << 13);
    next = next ^ (next >> 7);
    return next ^ (next << 17);
  endfunction

  always @(posedge clk) arb_rng_q <= xorshift(arb_rng_q);

  // Plane word code, written from the extended Hamming definition
  function automatic logic [PLANE_WORD_W-1:0] encode(input logic [PLANE_BODY_W-1:0] body);
    logic [PLANE_CHK_W-2:0] ham;
    logic par;
    ham = '0;
    for (int j = 0; j < PLANE_BODY_W; j++) begin
      int unsigned pos;
      pos = msf_secded_pkg::secded_pos(j);
      for (int i = 0; i < PLANE_CHK_W - 1; i++) if (pos[i]) ham[i] ^= body[j];
    end
    par = ^{body, ham};
    return {body, ~{par, ham}};
  endfunction

  // Port model: counters toward this OM, group index = request group code - 1
  int unsigned wait_cells[P][N][NUM_CLS];
  int unsigned ready_cells[P][N][NUM_CLS];
  int unsigned idle_cells[P][N][NUM_CLS];
  logic [CTR_W-1:0] pctr[P][ReqGroups][N];
  logic [CTR_W-1:0] psent[P][ReqGroups][N];
  int unsigned req_rr[P];
  int unsigned ret_rr[P];
  int unsigned pentry[P];
  logic [CTR_W-1:0] gcopy[P][CrdGroups][N];  // granted per class, then parked
  logic [N-1:0] starved_seen[P];
  int unsigned hold_since[P][N];
  int unsigned launch_ptr[P];
  int unsigned same_group_words;

  // Output-side sender model and the credits issued
  logic [CTR_W-1:0] osent[P][CrdGroups][N];
  logic [CTR_W-1:0] snap_val[P][CrdGroups][N];
  int unsigned orr[P];
  int unsigned oentry[P];
  int unsigned owait[P][CrdGroups];
  int unsigned issued_grant[P][N][NUM_CLS];
  int unsigned issued_park[P][N];
  int unsigned flight_arrive[$];
  int unsigned flight_out[$];
  int unsigned flight_src[$];
  int unsigned flight_cls[$];
  int unsigned out_queue[N];
  int unsigned out_src[N][$];
  int unsigned out_cls[N][$];
  int unsigned om_drops[N];  // cells of the output to drop in the OM
  int unsigned late_take[N];  // one take report of source - 1 with no cell
  int unsigned freed_from[P];  // cells of each source that left output 0
  int unsigned offer_id[P][NUM_CLS][$];  // tracked cells for output 0, oldest first
  int cell_window[$];  // window of a tracked cell, -1 outside the windows
  int cell_made_slot[$];  // first slot in which a tracked cell can move
  int cell_left_slot[$];  // slot a tracked cell left output 0, -1 until then
  int stopped_take[$];  // slots from the stop to each take of a stopped port
  int unsigned stop_slot;
  int unsigned stray_slot[$];  // slots in which every held port launches one cell

  // Egress ports, and the pacing tokens the specification predicts
  localparam int unsigned EgCells = CFG.eg_fifo_cells;
  localparam int unsigned TokenMax = 2;
  int unsigned eg_held[N];
  int unsigned eg_ready_pct[N];
  int unsigned eg_drained[N];
  int unsigned out_issued[N];
  int unsigned tok_model[N];
  bit drain_phase0[N];
  int unsigned token_checks;
  int unsigned token_empty_slots;
  int model_out[N];
  int unsigned cells_made;
  int unsigned cells_freed;
  int unsigned slot_now;
  int unsigned slot_abs;  // slot count since reset, never wraps
  int unsigned num_ports = P;
  int unsigned num_outs = N;
  int unsigned num_cls = NUM_CLS;

  // Scenario controls and tallies
  int unsigned load_pct;
  logic [N-1:0] stop_out;
  int unsigned req_err_pct;
  int unsigned crd_drop_pct;
  int unsigned ret_pct;
  logic traffic_on;
  int unsigned err_sent;
  int unsigned err_seen;
  int unsigned corr_sent;
  int unsigned corr_seen;
  int unsigned grants_seen;
  int unsigned parks_seen;
  int unsigned words_checked;
  int unsigned abs_checked;
  int unsigned policy_log_out;
  logic [CLS_W-1:0] policy_cls[$];
  int unsigned policy_src[$];
  int unsigned flow_src;
  int unsigned flow_out;
  int unsigned flow_cls;
  int unsigned flow_cells;
  int unsigned held_port = P;  // launches nothing while a test holds its cells
  bit held[P];
  int unsigned held_launch_every;  // a held port launches one cell in this many slots, 0: never
  int unsigned held_return_time;  // a held port returns its credits of output 0 after this, 0: never
  int unsigned held_since[P];  // slot of a held port's first credit or last launch
  int unsigned held_returns;  // credit-hold returns of held ports
  int unsigned cell_lat = CellLat;  // slots from a launch to the OM queue
  fault_e fault_kind;
  int unsigned fault_phase;
  logic fault_armed;
  logic fault_fired;
  logic fault_all;
  int unsigned sum_port;
  int unsigned sum_out;
  int unsigned sum_amount;

  function automatic int unsigned holding(input int unsigned p, input int unsigned d);
    return int'(CTR_W'(gcopy[p][NUM_CLS][d] - pctr[p][8][d] - pctr[p][9][d]));
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < num_ports; p++) begin
      for (int d = 0; d < num_outs; d++) begin
        for (int c = 0; c < num_cls; c++) begin
          wait_cells[p][d][c] = 0;
          ready_cells[p][d][c] = 0;
          idle_cells[p][d][c] = 0;
          issued_grant[p][d][c] = 0;
        end
        issued_park[p][d] = 0;
        hold_since[p][d] = 0;
        for (int g = 0; g < ReqGroups; g++) begin
          pctr[p][g][d]  = '0;
          psent[p][g][d] = '0;
        end
        for (int g = 0; g < CrdGroups; g++) begin
          gcopy[p][g][d] = '0;
          osent[p][g][d] = '0;
          snap_val[p][g][d] = '0;
        end
      end
      for (int g = 0; g < CrdGroups; g++) owait[p][g] = 0;
      req_rr[p] = 0;
      ret_rr[p] = 0;
      pentry[p] = 0;
      orr[p] = 0;
      oentry[p] = 0;
      starved_seen[p] = '0;
      launch_ptr[p] = 0;
    end
    for (int d = 0; d < num_outs; d++) begin
      out_queue[d] = 0;
      out_src[d].delete();
      om_drops[d] = 0;
      late_take[d] = 0;
      eg_held[d] = 0;
      tok_model[d] = TokenMax;
      model_out[d] = 0;
    end
    flight_arrive.delete();
    flight_out.delete();
    flight_src.delete();
    flight_cls.delete();
    foreach (out_cls[d]) out_cls[d].delete();
    foreach (offer_id[p, c]) offer_id[p][c].delete();
    cell_window.delete();
    cell_made_slot.delete();
    cell_left_slot.delete();
    stopped_take.delete();
    stray_slot.delete();
    foreach (held[p]) held[p] = 1'b0;
    foreach (freed_from[p]) freed_from[p] = 0;
    cells_made  = 0;
    cells_freed = 0;
  endfunction

  function automatic int unsigned resync();
    return (cfg.resync_interval == 0) ? 1 : 32'(cfg.resync_interval);
  endfunction

  // Request words of one meeting, by the port's pick order
  function automatic bit port_pending(input int unsigned p, input int unsigned g,
                                      input logic [CTR_W-1:0] rem[ReqGroups][N]);
    for (int d = 0; d < num_outs; d++) if (rem[g][d] != '0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int port_pick(input int unsigned p, input int unsigned list,
                                   input logic [CTR_W-1:0] rem[ReqGroups][N]);
    if (port_pending(p, 8, rem)) return 8;
    for (int kind = 0; kind < 2; kind++) begin
      if ((kind == 0) == (list == 1)) begin
        for (int step = 0; step < 4; step++) begin
          int unsigned c;
          c = (req_rr[p] + step) % 4;
          if (port_pending(p, c, rem)) begin
            req_rr[p] = (c + 1) % 4;
            return c;
          end
        end
      end else begin
        for (int step = 0; step < 5; step++) begin
          int unsigned x;
          int unsigned g;
          x = (ret_rr[p] + step) % 5;
          g = (x < 4) ? 4 + x : 9;
          if (port_pending(p, g, rem)) begin
            ret_rr[p] = (x + 1) % 5;
            return g;
          end
        end
      end
    end
    return -1;
  endfunction

  function automatic void port_words(input int unsigned p, input bit abs_word,
                                     output req_wbody_t word[2]);
    logic [CTR_W-1:0] rem[ReqGroups][N];
    req_inc_t field[4];
    int picked[4];
    for (int g = 0; g < ReqGroups; g++)
      for (int d = 0; d < num_outs; d++) rem[g][d] = pctr[p][g][d] - psent[p][g][d];
    for (int f = 0; f < 4; f++) begin
      int g;
      field[f] = '0;
      picked[f] = -1;
      if (f >= 2 && abs_word) continue;
      g = port_pick(p, (f == 3) ? 2 : 1, rem);
      picked[f] = g;
      if (g < 0) continue;
      field[f].grp = RGRP_W'(g + 1);
      for (int d = 0; d < num_outs; d++) begin
        logic [CTR_W-1:0] v;
        v = (rem[g][d] > DeltaMax) ? CTR_W'(DeltaMax) : rem[g][d];
        field[f].delta[d] = DELTA_W'(v);
        rem[g][d] -= v;
        psent[p][g][d] += v;
      end
    end
    if (picked[0] >= 0 && picked[0] == picked[1]) same_group_words++;
    for (int w = 0; w < 2; w++) begin
      word[w] = '0;
      word[w].state = PST_RUN;
      word[w].src = PORT_W'(p);
      word[w].payload = REQ_PAYLOAD_W'({field[2*w+1], field[2*w]});
    end
    if (abs_word) begin
      req_abs_t af;
      int unsigned g;
      int unsigned h;
      g = pentry[p] / Halves;
      h = pentry[p] % Halves;
      pentry[p] = (pentry[p] + 1) % (ReqGroups * Halves);
      af = '0;
      af.grp = RGRP_W'(g + 1);
      af.half = h[0];
      for (int v = 0; v < ABS_VALS; v++) begin
        af.val[v] = pctr[p][g][h*ABS_VALS+v];
        psent[p][g][h*ABS_VALS+v] = pctr[p][g][h*ABS_VALS+v];
      end
      word[1].abs = 1'b1;
      word[1].payload = REQ_PAYLOAD_W'(af);
    end
  endfunction

  // Expected credit words of one meeting, by the output's pick order
  function automatic void om_words(input int unsigned p, input bit abs_word,
                                   output crd_wbody_t word[2]);
    logic [CTR_W-1:0] rem[CrdGroups][N];
    bit pending[CrdGroups];
    bit sent_field[CrdGroups];
    crd_inc_t field[4];
    for (int g = 0; g < CrdGroups; g++) begin
      pending[g] = 1'b0;
      sent_field[g] = 1'b0;
      for (int d = 0; d < num_outs; d++) begin
        rem[g][d] = snap_val[p][g][d] - osent[p][g][d];
        if (rem[g][d] >= CTR_W'(1 << (CTR_W - 1))) begin
          $fatal(1, "port %0d group %0d output %0d: issued count went back", p, g, d);
        end
        if (rem[g][d] != '0) pending[g] = 1'b1;
      end
    end
    for (int f = 0; f < 4; f++) begin
      field[f] = '0;
      if (f >= 2 && abs_word) continue;
      for (int step = 0; step < CrdGroups; step++) begin
        int unsigned g;
        bit any;
        g = (orr[p] + step) % CrdGroups;
        any = 1'b0;
        for (int d = 0; d < num_outs; d++) if (rem[g][d] != '0) any = 1'b1;
        if (any) begin
          field[f].grp = (g < NUM_CLS) ? CGRP_GRANT + CGRP_W'(g) : CGRP_PARK;
          for (int d = 0; d < num_outs; d++) begin
            logic [CTR_W-1:0] v;
            v = (rem[g][d] > DeltaMax) ? CTR_W'(DeltaMax) : rem[g][d];
            field[f].delta[d] = DELTA_W'(v);
            rem[g][d] -= v;
            osent[p][g][d] += v;
          end
          sent_field[g] = 1'b1;
          orr[p] = (g + 1) % CrdGroups;
          break;
        end
      end
    end
    for (int w = 0; w < 2; w++) begin
      word[w] = '0;
      word[w].state = OST_RUN;
      word[w].dst = PORT_W'(p);
      word[w].payload = {field[2*w+1], field[2*w]};
    end
    if (abs_word) begin
      crd_abs_t af;
      int unsigned g;
      int unsigned h;
      g = oentry[p] / Halves;
      h = oentry[p] % Halves;
      oentry[p] = (oentry[p] + 1) % (CrdGroups * Halves);
      af = '0;
      af.grp = (g < NUM_CLS) ? CGRP_GRANT + CGRP_W'(g) : CGRP_PARK;
      af.half = h[0];
      for (int v = 0; v < ABS_VALS; v++) begin
        af.val[v] = snap_val[p][g][h*ABS_VALS+v];
        osent[p][g][h*ABS_VALS+v] = snap_val[p][g][h*ABS_VALS+v];
      end
      word[1].abs = 1'b1;
      word[1].payload = CRD_PAYLOAD_W'(af);
      abs_checked++;
    end

    // Every pending group gets a field within two meetings
    for (int g = 0; g < CrdGroups; g++) begin
      if (!pending[g] || sent_field[g]) begin
        owait[p][g] = 0;
      end else begin
        owait[p][g]++;
        if (owait[p][g] >= 2) begin
          $fatal(1, "slot %0d: port %0d group %0d pending for two meetings without a field",
                 slot_now, p, g);
        end
      end
    end
  endfunction

  // Give granted credits to waiting cells, return any extra
  function automatic void take_grant(input int unsigned p, input int unsigned d,
                                     input int unsigned c, input int unsigned amount);
    int unsigned used;
    used = (amount < wait_cells[p][d][c]) ? amount : wait_cells[p][d][c];
    wait_cells[p][d][c] -= used;
    ready_cells[p][d][c] += used;
    if (amount > used) begin
      pctr[p][4+c][d] += CTR_W'(amount - used);
      model_out[d] -= int'(amount - used);
    end
  endfunction

  // Apply one credit field at its port
  function automatic void port_field(input int unsigned p, input logic [CGRP_W-1:0] grp,
                                     input bit abs_field, input int unsigned d,
                                     input logic [CTR_W-1:0] val);
    int unsigned g;
    logic [CTR_W-1:0] change;
    if (grp == CGRP_NONE) return;
    g = (grp == CGRP_PARK) ? NUM_CLS : 32'(grp - CGRP_GRANT);
    change = abs_field ? val - gcopy[p][g][d] : val;
    if (change >= CTR_W'(1 << (CTR_W - 1))) begin
      $fatal(1, "slot %0d: port %0d group %0d output %0d went back", slot_now, p, g, d);
    end
    if (g < NUM_CLS) begin
      // granted never passes requested
      if (change > CTR_W'(pctr[p][g][d] - gcopy[p][g][d])) begin
        $fatal(1, "slot %0d: port %0d output %0d class %0d granted %0d beyond its requests", slot_now,
               p, d, g, change);
      end
      gcopy[p][g][d] += change;
      take_grant(p, d, g, change);
    end else begin
      gcopy[p][g][d] += change;
      if (holding(p, d) > 1) $fatal(1, "port %0d holds two idle credits for output %0d", p, d);
      if (change != 0) hold_since[p][d] = slot_now;
    end
  endfunction

  function automatic void port_word(input int unsigned p, input crd_wbody_t body);
    if (body.abs) begin
      crd_abs_t af;
      af = body.payload[$bits(crd_abs_t)-1:0];
      for (int v = 0; v < ABS_VALS; v++) begin
        port_field(p, af.grp, 1'b1, 32'(af.half) * ABS_VALS + v, af.val[v]);
      end
    end else begin
      crd_inc_pl_t pl;
      pl = body.payload;
      for (int d = 0; d < num_outs; d++) port_field(p, pl.a.grp, 1'b0, d, CTR_W'(pl.a.delta[d]));
      for (int d = 0; d < num_outs; d++) port_field(p, pl.b.grp, 1'b0, d, CTR_W'(pl.b.delta[d]));
    end
    starved_seen[p] = body.starved[N-1:0];
  endfunction

  // Take the snapshot of the next meeting's ports in phase 0
  // The output builds a meeting's words from the credits issued before the
  // slot ahead of it, which the issue monitor has counted by now.
  always @(negedge clk) begin
    if (rst_n && armed && !tb.ph) begin
      int unsigned im;
      im = (JIdx + K - ((slot_abs + 1) % K)) % K;
      for (int s = 0; s < num_outs; s++) begin
        int unsigned p;
        p = im * N + s;
        for (int d = 0; d < num_outs; d++) begin
          for (int c = 0; c < num_cls; c++) snap_val[p][c][d] = CTR_W'(issued_grant[p][d][c]);
          snap_val[p][NUM_CLS][d] = CTR_W'(issued_park[p][d]);
        end
      end
    end
  end

  // Check both credit words of every meeting, then apply them at the port
  // The lane register puts word 0 on the lane in phase 1 of the meeting and
  // word 1 in phase 0 of the slot after.
  crd_word_t crd_w0[N];

  always @(negedge clk) begin
    if (rst_n && armed) begin
      if (tb.ph) begin
        for (int s = 0; s < num_outs; s++) crd_w0[s] = crd[s];
      end else if (slot_abs > 1) begin
        int unsigned meeting;
        int unsigned im;
        bit abs_word;
        meeting = slot_abs - 1;
        im = (JIdx + K - (meeting % K)) % K;
        abs_word = ((meeting / K) % resync()) == 0;
        for (int s = 0; s < num_outs; s++) begin
          int unsigned p;
          crd_wbody_t want[2];
          crd_word_t got[2];
          p = im * N + s;
          om_words(p, abs_word, want);
          got[0] = crd_w0[s];
          got[1] = crd[s];
          for (int w = 0; w < 2; w++) begin
            want[w].starved = got[w].b.starved;
            if (got[w] != crd_word_t'(encode(want[w]))) begin
              $fatal(1, "slot %0d lane %0d word %0d: got %h, want %h (body %h)", meeting, s, w,
                     got[w], encode(want[w]), want[w]);
            end
            words_checked++;
          end
          if (got[0].b.starved != got[1].b.starved) $fatal(1, "starved bits change in a meeting");
          for (int w = 0; w < 2; w++) begin
            if (rnd(1000) >= crd_drop_pct * 10) port_word(p, want[w]);
          end
        end
      end
    end
  end

  // Make a cell at a port
  function automatic void new_cell(input int unsigned p, input int unsigned d,
                                   input int unsigned c);
    cells_made++;
    if (wait_cells[p][d][c] == 0 && holding(p, d) > 0) begin
      pctr[p][8][d]++;
      idle_cells[p][d][c]++;
    end else begin
      wait_cells[p][d][c]++;
      pctr[p][c][d]++;
    end
  endfunction

  // Make a cell for output 0 and track it until it leaves
  function automatic void offer_cell(input int unsigned p, input int unsigned c,
                                     input int window);
    offer_id[p][c].push_back(cell_window.size());
    cell_window.push_back(window);
    cell_made_slot.push_back(int'(slot_now) + 1);
    cell_left_slot.push_back(-1);
    new_cell(p, 0, c);
  endfunction

  // Note when a cell leaves output 0
  // The port model keeps counts, not cells, so the cells of one port and
  // class are taken to leave in the order they were made.
  function automatic void cell_left(input int unsigned p, input int unsigned c);
    if (offer_id[p][c].size() != 0) cell_left_slot[offer_id[p][c].pop_front()] = int'(slot_now);
    if (held[p]) stopped_take.push_back(int'(slot_now) - int'(stop_slot));
  endfunction

  // Port behaviour of one slot
  function automatic void port_slot(input int unsigned p);
    // launch one credited cell
    bit may_launch;
    may_launch = p != held_port && !held[p];
    if (held[p] && held_launch_every != 0) may_launch = rnd(held_launch_every) == 0;
    foreach (stray_slot[i]) if (held[p] && slot_now == stray_slot[i]) may_launch = 1'b1;
    for (int step = 0; step < num_outs * num_cls && may_launch; step++) begin
      int unsigned x;
      x = (launch_ptr[p] + step) % (N * NUM_CLS);
      if (ready_cells[p][x/NUM_CLS][x%NUM_CLS] + idle_cells[p][x/NUM_CLS][x%NUM_CLS] != 0) begin
        if (idle_cells[p][x/NUM_CLS][x%NUM_CLS] != 0) idle_cells[p][x/NUM_CLS][x%NUM_CLS]--;
        else ready_cells[p][x/NUM_CLS][x%NUM_CLS]--;
        flight_arrive.push_back(slot_now + cell_lat);
        flight_out.push_back(x / NUM_CLS);
        flight_src.push_back(p);
        flight_cls.push_back(x % NUM_CLS);
        launch_ptr[p] = (x + 1) % (N * NUM_CLS);
        held_since[p] = slot_now;
        break;
      end
    end

    // give back a held credit now and then, and request it again
    if (ret_pct != 0 && rnd(1000) < ret_pct) begin
      int unsigned d;
      int unsigned c;
      d = rnd(N);
      c = rnd(NUM_CLS);
      if (ready_cells[p][d][c] != 0) begin
        ready_cells[p][d][c]--;
        wait_cells[p][d][c]++;
        pctr[p][4+c][d]++;
        pctr[p][c][d]++;
        model_out[d]--;
      end
    end

    // return the credits of output 0 that a held port has kept unused for
    // the hold time since its first credit or its last launch, and request
    // them again, as the credit-hold return of the ingress does
    if (held[p] && held_return_time != 0) begin
      int unsigned kept;
      kept = 0;
      for (int c = 0; c < num_cls; c++) kept += ready_cells[p][0][c];
      if (kept == 0) begin
        held_since[p] = slot_now;
      end else if (slot_now - held_since[p] >= held_return_time) begin
        for (int c = 0; c < num_cls; c++) begin
          pctr[p][4+c][0] += CTR_W'(ready_cells[p][0][c]);
          pctr[p][c][0] += CTR_W'(ready_cells[p][0][c]);
          wait_cells[p][0][c] += ready_cells[p][0][c];
          model_out[0] -= int'(ready_cells[p][0][c]);
          ready_cells[p][0][c] = 0;
        end
        held_returns++;
        held_since[p] = slot_now;
      end
    end

    // return idle credits of starved outputs
    for (int d = 0; d < num_outs; d++) begin
      if (holding(p, d) > 0 && starved_seen[p][d] && slot_now - hold_since[p][d] > 40) begin
        pctr[p][9][d]++;
        model_out[d]--;
      end
    end
  endfunction

  // Place a fault on a lane word
  function automatic logic [PLANE_WORD_W-1:0] faulty(input fault_e kind,
                                                     input req_wbody_t body);
    req_wbody_t bad;
    logic [PLANE_WORD_W-1:0] word;
    bad = body;
    case (kind)
      F_SUM: ;
      F_SRC: bad.src = body.src ^ PORT_W'(N);
      F_STATE: bad.state = port_state_e'(2'd3);
      F_GROUP: bad.payload[$bits(req_inc_t)-1-:RGRP_W] = 4'd11 + 4'(rnd(5));
      F_UNUSED: bad.payload[REQ_PAYLOAD_W-1-rnd(6)] = 1'b1;
      F_EPOCH: bad.epoch = 1'b1;
      F_GROUP0_DELTA: begin
        bad.payload[2*$bits(req_inc_t)-1-:RGRP_W] = '0;
        bad.payload[$bits(req_inc_t)+rnd(32)] = 1'b1;
      end
      F_ABS_NONE: begin
        bad.abs = 1'b1;
        bad.payload = '0;
      end
      default: ;
    endcase
    word = encode(bad);
    case (kind)
      F_ONE_BIT: word[rnd(PLANE_WORD_W)] ^= 1'b1;
      F_TWO_BITS: begin
        int unsigned first;
        first = rnd(PLANE_WORD_W);
        word[first] ^= 1'b1;
        word[(first+1+rnd(PLANE_WORD_W-1))%PLANE_WORD_W] ^= 1'b1;
      end
      F_ZERO: word = '0;
      default: ;
    endcase
    return word;
  endfunction

  // A word whose returned and idle-returned changes for one output pass the
  // bound alone but not together
  function automatic bit sum_word(input int unsigned p, inout req_wbody_t body);
    req_inc_t ret_field;
    req_inc_t iret_field;
    for (int d = 0; d < num_outs; d++) begin
      if (holding(p, d) == 1 && model_out[d] >= 1 && model_out[d] <= int'(DeltaMax)) begin
        ret_field = '0;
        ret_field.grp = RGRP_RET;
        ret_field.delta[d] = DELTA_W'(model_out[d]);
        iret_field = '0;
        iret_field.grp = RGRP_IRET;
        iret_field.delta[d] = 4'd1;
        body.abs = 1'b0;
        body.payload = REQ_PAYLOAD_W'({iret_field, ret_field});
        sum_port = p;
        sum_out = d;
        sum_amount = model_out[d];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Drive one slot: request lanes, OM status and the port models
  bit          take_now[N];
  int unsigned take_src[N];

  task automatic run_slot();
    int unsigned im;
    int unsigned take_cls;
    req_wbody_t words[N][2];
    logic [PLANE_WORD_W-1:0] lane_word[2][N];
    bit abs_word;
    bit skip_fault;

    do begin
      @(posedge clk);
      #1;
    end while (tb.ph !== 1'b0);
    slot_now = slot_abs;
    skip_fault = 1'b0;
    if (slot_now % 1024 != tb.slot) $fatal(1, "testbench slot count lost step");

    // traffic
    if (traffic_on) begin
      for (int p = 0; p < num_ports; p++) begin
        if (rnd(1000) < load_pct) begin
          new_cell(p, rnd(N), rnd(NUM_CLS));
        end
      end
    end
    if (flow_cells != 0) begin
      new_cell(flow_src, flow_out, flow_cls);
      flow_cells--;
    end
    for (int p = 0; p < num_ports; p++) port_slot(p);

    // words of the ports of IM (J - slot + LANE_LAT) mod k, sent LANE_LAT slots ago
    im = (JIdx + LANE_LAT + K - (slot_now % K)) % K;
    abs_word = (((slot_now - LANE_LAT) / K) % resync()) == 0;
    for (int s = 0; s < num_outs; s++) begin
      int unsigned r;
      r = (s + slot_now / 3) % N;
      port_words(im * N + s, abs_word, words[r]);
      if (fault_armed && r == 0 && !(fault_kind inside {F_NONE, F_ONE_BIT, F_SUM})) begin
        // give the discarded word requests that would show if it were applied
        req_inc_t extra;
        extra = '0;
        extra.grp = RGRP_REQ;
        for (int d = 0; d < num_outs; d++) extra.delta[d] = 4'd3;
        words[0][fault_phase].abs = 1'b0;
        words[0][fault_phase].payload[2*$bits(req_inc_t)-1:$bits(req_inc_t)] = extra;
      end
      if (fault_armed && r == 0 && fault_kind == F_SUM) begin
        if (!sum_word(im * N + s, words[0][fault_phase])) skip_fault = 1'b1;
      end
      for (int w = 0; w < 2; w++) begin
        fault_e kind;
        kind = F_NONE;
        if (req_err_pct != 0 && rnd(100) < req_err_pct) begin
          kind = (rnd(2) == 0) ? F_ONE_BIT : F_TWO_BITS;
        end
        if (fault_all && kind == F_NONE) kind = F_ONE_BIT;
        if (fault_armed && !skip_fault && r == 0 && w == fault_phase && fault_kind != F_CLASH) begin
          kind = fault_kind;
        end
        lane_word[w][r] = faulty(kind, words[r][w]);
        if (kind == F_ONE_BIT) corr_sent++;
        else if (kind != F_NONE) err_sent++;
      end
    end
    if (fault_armed && fault_kind == F_CLASH) begin
      lane_word[fault_phase][1] = lane_word[fault_phase][0];
      err_sent += 2;
    end
    if (fault_armed && !skip_fault) begin
      fault_fired = 1'b1;
      fault_armed = 1'b0;
    end

    // cells leave the output queues
    while (flight_arrive.size() != 0 && flight_arrive[0] <= slot_now) begin
      int unsigned d;
      void'(flight_arrive.pop_front());
      d = flight_out.pop_front();
      out_queue[d]++;
      out_src[d].push_back(flight_src.pop_front());
      out_cls[d].push_back(flight_cls.pop_front());
    end
    // The OM reads into the egress only while it has room for four cells.
    // The egress reports the source of every cell it takes, in phase 0 for
    // even outputs and in phase 1 for odd ones. A cell dropped in the OM
    // frees its credit and is never taken.
    for (int d = 0; d < num_outs; d++) begin
      status[d] = '0;
      status[d].stop = stop_out[d];
      take_now[d] = 1'b0;
      if (out_queue[d] != 0 && eg_held[d] + 4 <= EgCells) begin
        out_queue[d]--;
        status[d].freed = 4'd1;
        model_out[d]--;
        cells_freed++;
        take_src[d] = out_src[d].pop_front();
        take_cls = out_cls[d].pop_front();
        if (d == 0) begin
          freed_from[take_src[d]]++;
          cell_left(take_src[d], take_cls);
        end
        if (om_drops[d] != 0) begin
          om_drops[d]--;
        end else begin
          eg_held[d]++;
          take_now[d] = 1'b1;
        end
      end
      if (late_take[d] != 0 && !take_now[d]) begin
        take_now[d] = 1'b1;
        take_src[d] = late_take[d] - 1;
        late_take[d] = 0;
      end
    end

    // each egress port sends at most one cell per slot, drained in phase 0
    for (int d = 0; d < num_outs; d++) begin
      pace[d].level = EG_LEVEL_W'(eg_held[d]);
      pace[d].drain = eg_held[d] != 0 && rnd(100) < eg_ready_pct[d];
      pace[d].take = take_now[d] && d % 2 == 0;
      pace[d].src = PORT_W'(take_src[d]);
      drain_phase0[d] = pace[d].drain;
      if (pace[d].drain) begin
        eg_held[d]--;
        eg_drained[d]++;
      end
    end

    for (int r = 0; r < num_outs; r++) req[r] = lane_word[0][r];
    @(posedge clk);
    #1;
    for (int r = 0; r < num_outs; r++) req[r] = lane_word[1][r];
    for (int d = 0; d < num_outs; d++) begin
      pace[d].level = EG_LEVEL_W'(eg_held[d]);
      pace[d].drain = 1'b0;
      pace[d].take = take_now[d] && d % 2 == 1;
    end
  endtask

  // Watch credits issued at the end of each slot, mid-cycle so that nothing moves
  always @(negedge clk) begin
    if (rst_n && armed && tb.ph) begin
      for (int d = 0; d < num_outs; d++) begin
        int unsigned src;
        if (u_dut.grant_vld[d] || u_dut.park_vld[d]) begin
          if (model_out[d] >= int'(u_dut.cap)) begin
            $fatal(1, "output %0d issued with %0d outstanding, cap %0d", d, model_out[d],
                   u_dut.cap);
          end
          if (status[d].stop) $fatal(1, "output %0d issued while stopped", d);
          model_out[d]++;
          out_issued[d]++;
        end
        if (u_dut.grant_vld[d]) begin
          src = u_dut.grant_src[d];
          issued_grant[src][d][u_dut.grant_cls[d]]++;
          grants_seen++;
          if (d == policy_log_out) begin
            policy_cls.push_back(u_dut.grant_cls[d]);
            policy_src.push_back(src);
          end
        end
        if (u_dut.park_vld[d]) begin
          int unsigned holders;
          src = u_dut.park_src[d];
          if (CTR_W'(issued_park[src][d] - pctr[src][8][d] - pctr[src][9][d]) != 0) begin
            $fatal(1, "idle credit for output %0d parked at port %0d, which holds one", d, src);
          end
          issued_park[src][d]++;
          parks_seen++;
          holders = 0;
          for (int p = 0; p < num_ports; p++) begin
            holders += int'(CTR_W'(issued_park[p][d] - pctr[p][8][d] - pctr[p][9][d]) != 0);
          end
          if (holders > idle_cap()) begin
            $fatal(1, "output %0d has %0d idle credits parked, limit %0d", d, holders, idle_cap());
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && armed && tb.ph) slot_abs <= slot_abs + 1;
  end

  // Follow the pacing tokens of every output from the egress reports
  logic [N-1:0][1:0] dut_tokens;

  for (genvar d = 0; d < N; d++) begin : g_tokens
    assign dut_tokens[d] = u_dut.g_out[d].u_out.token_q;
  end

  always @(negedge clk) begin
    if (rst_n && armed && tb.ph) begin
      for (int d = 0; d < num_outs; d++) begin
        int issued;
        bit earn;
        if (int'(dut_tokens[d]) != int'(tok_model[d])) begin
          $fatal(1, "slot %0d output %0d holds %0d pacing tokens, %0d expected", slot_abs, d,
                 dut_tokens[d], tok_model[d]);
        end
        token_checks++;
        if (tok_model[d] == 0) token_empty_slots++;
        issued = int'(u_dut.grant_vld[d] || u_dut.park_vld[d]);
        if (issued != 0 && tok_model[d] == 0) begin
          $fatal(1, "slot %0d output %0d issued without a pacing token", slot_abs, d);
        end
        earn = int'(pace[d].level) <= 4 || drain_phase0[d] || pace[d].drain;
        tok_model[d] = tok_model[d] - issued + int'(earn);
        if (tok_model[d] > TokenMax) tok_model[d] = TokenMax;
        drain_phase0[d] = 1'b0;
      end
    end
  end

  // Report each range error with the word that caused it
  for (genvar s = 0; s < N; s++) begin : g_range_log
    always @(negedge clk) begin
      if (rst_n && armed && u_dut.range_err[s]) begin
        $display("tb_credit_sched: slot %0d lane %0d range error", slot_abs, s);
      end
    end
  end

  // Count plane errors and corrected words reported
  always @(negedge clk) begin
    if (rst_n && armed) begin
      err_seen  += plane_err;
      corr_seen += plane_corr;
    end
  end

  function automatic int unsigned idle_cap();
    int unsigned cap;
    cap = u_dut.cap;
    return (cfg.idle_limit < cap / 2) ? cfg.idle_limit : cap / 2;
  endfunction

  task automatic do_reset();
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    armed = 1'b1;
    req = '0;
    status = '0;
    pace = '0;
    fault_armed = 1'b0;
    for (int d = 0; d < num_outs; d++) status[d].stop = stop_out[d];
    repeat (3) @(posedge clk);
    model_reset();
    slot_abs = 0;
    policy_cls.delete();
    policy_src.delete();
    @(negedge clk);
    rst_n = 1'b1;
    // idle words while the stores clear
    run_slots(2 * K);
  endtask

  task automatic run_slots(input int unsigned count);
    repeat (count) run_slot();
  endtask

  function automatic int unsigned cells_waiting();
    int unsigned total;
    total = flight_arrive.size();
    for (int p = 0; p < num_ports; p++)
    for (int d = 0; d < num_outs; d++)
    for (int c = 0; c < num_cls; c++)
    total += wait_cells[p][d][c] + ready_cells[p][d][c] + idle_cells[p][d][c];
    for (int d = 0; d < num_outs; d++) total += out_queue[d] + eg_held[d];
    return total;
  endfunction

  // Let traffic finish, then check every copy and count
  task automatic settle(input string name, input int unsigned slots);
    traffic_on = 1'b0;
    req_err_pct = 0;
    crd_drop_pct = 0;
    ret_pct = 0;
    stop_out = '0;
    foreach (eg_ready_pct[d]) eg_ready_pct[d] = 100;
    run_slots(slots);
    if (cells_waiting() != 0) $fatal(1, "%s: %0d cells still waiting", name, cells_waiting());
    for (int p = 0; p < num_ports; p++)
      for (int d = 0; d < num_outs; d++)
        for (int c = 0; c < num_cls; c++) begin
          if (gcopy[p][c][d] != CTR_W'(issued_grant[p][d][c])) begin
            $fatal(1, "%s: port %0d output %0d class %0d holds %0d granted, %0d issued", name, p,
                   d, c, gcopy[p][c][d], CTR_W'(issued_grant[p][d][c]));
          end
        end
    for (int d = 0; d < num_outs; d++) begin
      int unsigned holders;
      holders = 0;
      for (int p = 0; p < num_ports; p++) begin
        if (gcopy[p][NUM_CLS][d] != CTR_W'(issued_park[p][d])) begin
          $fatal(1, "%s: port %0d output %0d holds %0d parked, %0d issued", name, p, d,
                 gcopy[p][NUM_CLS][d], CTR_W'(issued_park[p][d]));
        end
        holders += holding(p, d);
      end
      if (model_out[d] != int'(holders) || int'(u_dut.outstanding[d]) != model_out[d]) begin
        $fatal(1, "%s: output %0d outstanding %0d, model %0d, idle credits held %0d", name, d,
               u_dut.outstanding[d], model_out[d], holders);
      end
    end
    $display("tb_credit_sched: %s settled, %0d cells, %0d grants, %0d parks, %0d words checked",
             name, cells_made, grants_seen, parks_seen, words_checked);
    if (err_seen != err_sent || corr_seen != corr_sent) begin
      $display("tb_credit_sched: %s: %0d plane errors and %0d corrected words counted, %0d and %0d injected",
               name, err_seen, corr_seen, err_sent, corr_sent);
    end
  endtask
  // Predicted grant order for the class policy check
  function automatic void check_policy(input int unsigned count, input logic [2:0][7:0] weight,
                                       input int unsigned srcs[NUM_CLS][$]);
    int unsigned ptr[NUM_CLS];
    int unsigned wrr_cls;
    int unsigned wrr_used;
    int unsigned w;
    foreach (ptr[c]) ptr[c] = 0;
    wrr_cls  = 1;
    wrr_used = 0;
    for (int g = 0; g < count; g++) begin
      int unsigned cls;
      int unsigned src;
      w = (weight[wrr_cls-1] == 0) ? 1 : weight[wrr_cls-1];
      if (srcs[0].size() != 0) begin
        cls = 0;
      end else if (srcs[wrr_cls].size() != 0 && wrr_used < w) begin
        cls = wrr_cls;
        wrr_used++;
      end else begin
        cls = wrr_cls;
        for (int step = 1; step <= 3; step++) begin
          int unsigned cand;
          cand = (wrr_cls - 1 + step) % 3 + 1;
          if (srcs[cand].size() != 0) begin
            cls = cand;
            break;
          end
        end
        wrr_cls  = cls;
        wrr_used = 1;
      end
      // lowest source at or above the pointer, else the lowest
      src = P;
      foreach (srcs[cls][x]) if (srcs[cls][x] >= ptr[cls] && srcs[cls][x] < src) src = srcs[cls][x];
      if (src == P) foreach (srcs[cls][x]) if (srcs[cls][x] < src) src = srcs[cls][x];
      ptr[cls] = (src + 1) % P;
      if (policy_cls[g] != CLS_W'(cls) || policy_src[g] != src) begin
        $fatal(1, "grant %0d: class %0d source %0d, want class %0d source %0d", g, policy_cls[g],
               policy_src[g], cls, src);
      end
    end
  endfunction

  // A cell takes an idle credit, then its port drops it and returns the
  // credit through the returned counter of its class
  task automatic drop_idle_cell(input int unsigned d, input int unsigned c);
    int unsigned p;
    int unsigned errs_before;
    p = P;
    for (int q = num_ports - 1; q >= 0; q--) if (holding(q, d) != 0) p = q;
    if (p == P) $fatal(1, "idle drop: no port holds an idle credit for output %0d", d);
    errs_before = err_seen;
    pctr[p][8][d]++;
    run_slots(40);
    pctr[p][4+c][d]++;
    model_out[d]--;
    $display("tb_credit_sched: port %0d drops an idle-credited cell for output %0d class %0d", p,
             d, c);
    settle("idle-credited drop", 400);
    if (err_seen != errs_before) begin
      $fatal(1, "idle drop: %0d plane errors for a legal return", err_seen - errs_before);
    end
  endtask

  // The returned change reaches the output a meeting ahead of the idle use
  // that it rests on, which the bound must accept
  task automatic return_race(input int unsigned d, input int unsigned c);
    int unsigned p;
    int unsigned errs_before;
    p = P;
    for (int q = num_ports - 1; q >= 0; q--) if (holding(q, d) != 0) p = q;
    if (p == P) $fatal(1, "return race: no port holds an idle credit for output %0d", d);
    errs_before = err_seen;
    pctr[p][4+c][d]++;
    model_out[d]--;
    run_slots(2 * K);
    pctr[p][8][d]++;
    $display("tb_credit_sched: port %0d returns an idle-credited cell for output %0d ahead of its idle use",
             p, d);
    settle("return race", 400);
    if (err_seen != errs_before) begin
      $fatal(1, "return race: %0d plane errors for a legal return", err_seen - errs_before);
    end
  endtask

  // A change outside its range is counted and leaves the output alone; the
  // port keeps sending the bad counter, so the test starts afresh after it
  task automatic range_error(input string name, input int unsigned group, input int unsigned d,
                             input int unsigned amount);
    int unsigned p;
    int unsigned errs_before;
    int unsigned out_before;
    run_slots(300);
    p = P;
    for (int q = num_ports - 1; q >= 0; q--) begin
      if (holding(q, d) == 0 && issued_grant[q][d][0] == 0) p = q;
    end
    if (p == P) $fatal(1, "%s: no port without credits for output %0d", name, d);
    errs_before = err_seen;
    out_before  = u_dut.outstanding[d];
    if (amount == 0) amount = out_before + 1;
    pctr[p][group][d] += CTR_W'(amount);
    run_slots(40);
    if (err_seen == errs_before) $fatal(1, "%s: not counted as a plane error", name);
    if (u_dut.outstanding[d] != out_before || u_dut.out_hold[d][p]) begin
      $fatal(1, "%s: outstanding %0d, was %0d, hold %0b", name, u_dut.outstanding[d], out_before,
             u_dut.out_hold[d][p]);
    end
    $display("tb_credit_sched: %s from port %0d discarded, %0d plane errors", name, p,
             err_seen - errs_before);
    err_sent += err_seen - errs_before;
    do_reset();
  endtask

  // Field B of a word is checked on the bound that field A left
  task automatic sum_bound();
    int unsigned errs_before;
    fault_kind  = F_SUM;
    fault_phase = 0;
    fault_fired = 1'b0;
    fault_armed = 1'b1;
    errs_before = err_seen;
    while (!fault_fired) run_slot();
    run_slots(4);
    if (err_seen != errs_before + 1) begin
      $fatal(1, "sum bound: %0d plane errors, want 1", err_seen - errs_before);
    end
    if (u_dut.outstanding[sum_out] != 0 || !u_dut.out_hold[sum_out][sum_port]) begin
      $fatal(1, "sum bound: outstanding %0d, want 0 after a return of %0d, idle credit held %0b",
             u_dut.outstanding[sum_out], sum_amount, u_dut.out_hold[sum_out][sum_port]);
    end
    $display("tb_credit_sched: returns of %0d and idle return 1 against %0d outstanding, field B discarded",
             sum_amount, sum_amount);
    do_reset();
  endtask

  // A faulty word is discarded and counted, and its requests never grant
  task automatic fault_word(input fault_e kind, input int unsigned phase);
    int unsigned errs_before;
    int unsigned grants_before;
    int unsigned sent_before;
    fault_kind    = kind;
    fault_phase   = phase;
    fault_fired   = 1'b0;
    fault_armed   = 1'b1;
    errs_before   = err_seen;
    sent_before   = err_sent;
    grants_before = grants_seen;
    while (!fault_fired) run_slot();
    run_slots(40);
    if (err_seen - errs_before != err_sent - sent_before || err_seen == errs_before) begin
      $fatal(1, "fault %s: %0d plane errors, want %0d", kind.name(), err_seen - errs_before,
             err_sent - sent_before);
    end
    if (grants_seen != grants_before) $fatal(1, "fault %s: the discarded word granted", kind.name());
  endtask

  // One flow passes 4,096 granted credits, then its last credited cell is
  // dropped and its credit returned with no grant to follow
  task automatic bound_wrap(input int unsigned p, input int unsigned d, input int unsigned c);
    int unsigned errs_before;
    int unsigned waited;
    flow_src   = p;
    flow_out   = d;
    flow_cls   = c;
    flow_cells = 4095;
    run_slots(4200);
    settle("4,095-cell flow", 300);
    held_port = p;
    new_cell(p, d, c);
    waited = 0;
    while (ready_cells[p][d][c] == 0) begin
      run_slot();
      waited++;
      if (waited > 200) $fatal(1, "bound wrap: the last cell got no credit");
    end
    if (issued_grant[p][d][c] != 4096) begin
      $fatal(1, "bound wrap: %0d credits issued, want 4096", issued_grant[p][d][c]);
    end
    errs_before = err_seen;
    ready_cells[p][d][c]--;
    pctr[p][4+c][d]++;
    model_out[d]--;
    held_port = P;
    $display("tb_credit_sched: port %0d returns credit 4,096 of output %0d class %0d", p, d, c);
    settle("bound wrap", 400);
    if (err_seen != errs_before) begin
      $fatal(1, "bound wrap: %0d plane errors for a legal return", err_seen - errs_before);
    end
  endtask


  // Share counts and model tallies of every output
  localparam int unsigned OwedMax = 8;
  localparam int unsigned FairEvery = 8;

  logic [N-1:0][P-1:0][7:0] dut_share;
  int unsigned tally_over[N];
  int unsigned tally_decided[N];
  int unsigned tally_class0[N];
  int unsigned tally_fair[N];
  int unsigned tally_swap[N];
  int unsigned tally_debt[N];
  int unsigned tally_take[N];
  int unsigned tally_ret[N];
  int unsigned tally_clear[N];
  int unsigned tally_clear_issue[N];
  int unsigned tally_clamp[N];
  int unsigned tally_checks[N];
  int unsigned out0_cls[NUM_CLS];
  bit          share_exact = 1'b1;

  for (genvar d = 0; d < N; d++) begin : g_share
    assign dut_share[d] = u_dut.g_out[d].u_out.share_q;

    always @(negedge clk) begin
      u_dut.g_out[d].u_out.share_exact = share_exact;
      tally_over[d] = u_dut.g_out[d].u_out.u_issue_check.over_grants;
      tally_decided[d] = u_dut.g_out[d].u_out.u_issue_check.share_decided;
      tally_class0[d] = u_dut.g_out[d].u_out.u_issue_check.class0_over;
      tally_fair[d] = u_dut.g_out[d].u_out.u_issue_check.fair_grants;
      tally_swap[d] = u_dut.g_out[d].u_out.u_issue_check.swaps;
      tally_debt[d] = u_dut.g_out[d].u_out.u_issue_check.debts;
      tally_take[d] = u_dut.g_out[d].u_out.u_issue_check.take_falls;
      tally_ret[d] = u_dut.g_out[d].u_out.u_issue_check.ret_falls;
      tally_clear[d] = u_dut.g_out[d].u_out.u_issue_check.clears;
      tally_clear_issue[d] = u_dut.g_out[d].u_out.u_issue_check.clear_issues;
      tally_clamp[d] = u_dut.g_out[d].u_out.u_issue_check.clamps;
      tally_checks[d] = u_dut.g_out[d].u_out.u_issue_check.checks;
    end
  end

  always @(negedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) out0_cls[c] = u_dut.g_out[0].u_out.u_issue_check.grants_cls[c];
  end

  function automatic int unsigned tally(input int unsigned values[N]);
    int unsigned total;
    total = 0;
    foreach (values[d]) total += values[d];
    return total;
  endfunction

  // Release output 0 for a while and log its grants
  task automatic release_out0(input int unsigned slots);
    policy_cls.delete();
    policy_src.delete();
    policy_log_out = 0;
    stop_out[0] = 1'b0;
    run_slots(slots);
    stop_out[0] = 1'b1;
    policy_log_out = N;
  endtask

  function automatic void expect_share(input string name, input int unsigned d,
                                       input int unsigned src, input int unsigned want);
    if (32'(dut_share[d][src]) != want) begin
      $fatal(1, "%s: share count of source %0d at output %0d is %0d, want %0d", name, src, d,
             dut_share[d][src], want);
    end
  endfunction

  function automatic int unsigned waiting_from(input int unsigned first, input int unsigned count,
                                               input int unsigned d, input int unsigned c);
    int unsigned total;
    total = 0;
    for (int p = first; p < first + count; p++) total += wait_cells[p][d][c];
    return total;
  endfunction

  // Directed cases of the source share at output 0, with the share of 8,
  // no idle credits and held ports, so that the counts follow from the grants
  task automatic share_cases();
    int unsigned first;
    share = 8'd8;
    cfg.idle_limit = 7'd0;
    cfg.credit_weight = {8'd1, 8'd1, 8'd1};
    stop_out = '1;
    do_reset();
    held[3] = 1'b1;
    held[44] = 1'b1;

    // Source 3 reaches the share, source 44 stays under it
    repeat (8) new_cell(3, 0, 1);
    repeat (2) new_cell(44, 0, 2);
    run_slots(40);
    release_out0(40);
    if (issued_grant[3][0][1] != 8 || issued_grant[44][0][2] != 2) begin
      $fatal(1, "share: %0d and %0d credits issued, want 8 and 2", issued_grant[3][0][1],
             issued_grant[44][0][2]);
    end
    expect_share("eight grants", 0, 3, 8);
    expect_share("two grants", 0, 44, 2);

    // Over the share, source 3 waits behind sources under it of its own
    // class and of another weighted class, and is served once they are done
    repeat (8) new_cell(3, 0, 1);
    repeat (3) new_cell(12, 0, 1);
    repeat (3) new_cell(20, 0, 2);
    run_slots(60);
    release_out0(80);
    if (policy_src.size() != 14) $fatal(1, "share: %0d grants, want 14", policy_src.size());
    for (int g = 0; g < 14; g++) begin
      if ((g < 6) != (policy_src[g] inside {12, 20})) begin
        $fatal(1, "share: grant %0d went to source %0d class %0d", g, policy_src[g],
               policy_cls[g]);
      end
    end
    expect_share("sixteen grants", 0, 3, 16);
    $display("tb_credit_sched: a source over the share waits behind 6 grants to sources under it, then gets its 8");

    // Class 0 of a source over the share still goes ahead of every
    // weighted class
    repeat (3) new_cell(3, 0, 0);
    repeat (3) new_cell(28, 0, 3);
    repeat (2) new_cell(36, 0, 1);
    run_slots(60);
    release_out0(60);
    if (policy_src.size() != 8) $fatal(1, "share: %0d grants, want 8", policy_src.size());
    for (int g = 0; g < 3; g++) begin
      if (policy_cls[g] != 0 || policy_src[g] != 3) begin
        $fatal(1, "share: class 0 grant %0d went to class %0d source %0d", g, policy_cls[g],
               policy_src[g]);
      end
    end
    expect_share("nineteen grants", 0, 3, 19);
    $display("tb_credit_sched: class 0 of a source over the share served ahead of weighted classes");

    // Returned credits take the count down
    for (int r = 0; r < 5; r++) begin
      ready_cells[3][0][1]--;
      wait_cells[3][0][1]++;
      pctr[3][5][0]++;
      pctr[3][1][0]++;
      model_out[0]--;
    end
    run_slots(40);
    expect_share("five returns", 0, 3, 14);

    // Egress take reports take it down to zero while source 44 keeps credits out
    held[3] = 1'b0;
    run_slots(60);
    if (u_dut.outstanding[0] != 2) begin
      $fatal(1, "share: %0d credits outstanding, want the 2 of source 44", u_dut.outstanding[0]);
    end
    expect_share("fourteen cells taken", 0, 3, 0);
    expect_share("held cells", 0, 44, 2);
    $display("tb_credit_sched: returns and egress take reports brought the count from 19 to 0");

    // A cell dropped in the OM leaves its count high until the output has
    // had nothing outstanding for four slots
    share_exact = 1'b0;
    om_drops[0] = 1;
    held[44] = 1'b0;
    first = tally(tally_clear);
    run_slots(60);
    if (u_dut.outstanding[0] != 0) $fatal(1, "share: output 0 did not drain");
    if (tally(tally_clear) == first) $fatal(1, "share: no count cleared at outstanding 0");
    expect_share("OM drop and clear", 0, 44, 0);

    // The five returned cells are granted from outstanding 0, and the first
    // grant, in the cycle of the clear, still counts
    first = tally(tally_clear_issue);
    release_out0(40);
    if (tally(tally_clear_issue) == first) $fatal(1, "share: no grant in a cycle of the clear");
    $display("tb_credit_sched: count cleared after four quiet slots, and a grant in the same cycle counted");

    // A take report that comes late, after the clear, is clamped at zero
    run_slots(40);
    first = tally(tally_clamp);
    late_take[0] = 45;
    run_slots(4);
    if (tally(tally_clamp) == first) $fatal(1, "share: late take report not clamped");
    expect_share("late take", 0, 44, 0);
    settle("share cases", 400);
    share_exact = 1'b1;
    cfg.idle_limit = 7'd64;
  endtask

  // A count saturates at 255: cells of one source dropped in the OM
  task automatic share_saturation();
    int unsigned peak;
    share_exact = 1'b0;
    share = 8'd8;
    cfg.idle_limit = 7'd0;
    stop_out = '0;
    do_reset();
    om_drops[1] = 300;
    flow_src = 7;
    flow_out = 1;
    flow_cls = 2;
    flow_cells = 300;
    peak = 0;
    for (int slot = 0; slot < 290; slot++) begin
      run_slot();
      if (32'(dut_share[1][7]) > peak) peak = 32'(dut_share[1][7]);
    end
    $display("tb_credit_sched: 300 credits with no take: the count peaked at %0d", peak);
    // The count rises at most one a slot, and the source is quiet at most
    // 128 slots after its count was 0, so the flag lag allows 130.
    if (peak > 130) begin
      $fatal(1, "share: a source with no take reached a count of %0d", peak);
    end
    settle("saturation", 400);
    share_exact = 1'b1;
    cfg.idle_limit = 7'd64;
  endtask

  // Weighted classes keep their weights against the share: class 1 from
  // one source, class 2 from 40, both backlogged at output 0, weights 1.
  // A class-0 source over the share is served whenever it asks.
  task automatic share_class_pair();
    int unsigned start[NUM_CLS];
    int unsigned total;
    int unsigned want_half;
    int unsigned c0_cells;
    share = 8'd8;
    cfg.idle_limit = 7'd0;
    cfg.credit_weight = {8'd1, 8'd1, 8'd1};
    stop_out = '0;
    do_reset();
    held[60] = 1'b1;
    repeat (8) new_cell(60, 0, 2);
    run_slots(40);
    c0_cells = 0;
    for (int slot = 0; slot < 4000; slot++) begin
      if (wait_cells[3][0][1] < 20) new_cell(3, 0, 1);
      if (waiting_from(16, 40, 0, 2) < 100) new_cell(16 + rnd(40), 0, 2);
      // Keep source 60 at a quarter of the cap or less, since its port
      // launches nothing and above that it would be held back
      if (slot % 200 == 0) begin
        new_cell(60, 0, 0);
        c0_cells++;
      end
      if (slot == 1000) foreach (start[c]) start[c] = out0_cls[c];
      run_slot();
    end
    total = (out0_cls[1] - start[1]) + (out0_cls[2] - start[2]);
    want_half = total / 2;
    $display("tb_credit_sched: class pair over 3,000 slots: class 1 %0d, class 2 %0d grants, %0d swaps and %0d owed grants at output 0",
             out0_cls[1] - start[1], out0_cls[2] - start[2], tally_swap[0], tally_debt[0]);
    if (out0_cls[1] - start[1] + 3 * OwedMax + 1 < want_half
        || out0_cls[1] - start[1] > want_half + 3 * OwedMax + 1) begin
      $fatal(1, "share: class 1 got %0d of %0d weighted grants", out0_cls[1] - start[1], total);
    end
    if (issued_grant[60][0][0] != c0_cells) begin
      $fatal(1, "share: class 0 granted %0d of %0d", issued_grant[60][0][0], c0_cells);
    end
    if (tally_debt[0] == 0) $fatal(1, "share: no grant to a class owed its turn");
    held[60] = 1'b0;
    settle("class pair", 1500);
    cfg.idle_limit = 7'd64;
  endtask

  // A source whose count leaked 20 high by cells dropped in the OM is
  // still served within FairEvery x P grants of its class, against 40
  // sources under the share at full load, in a weighted class and in class 0
  task automatic share_leak(input int unsigned cls);
    int unsigned leak_src;
    int unsigned since;
    int unsigned worst;
    int unsigned served;
    leak_src = 5;
    share_exact = 1'b0;
    share = 8'd8;
    cfg.idle_limit = 7'd0;
    stop_out = '0;
    do_reset();
    held[44] = 1'b1;
    repeat (2) new_cell(44, 0, 3);
    om_drops[0] = 20;
    repeat (20) new_cell(leak_src, 0, cls);
    run_slots(80);
    expect_share("leak", 0, leak_src, 20);
    policy_cls.delete();
    policy_src.delete();
    policy_log_out = 0;
    for (int slot = 0; slot < 4000; slot++) begin
      if (wait_cells[leak_src][0][cls] < 20) new_cell(leak_src, 0, cls);
      if (waiting_from(16, 40, 0, cls) < 100) new_cell(16 + rnd(40), 0, cls);
      run_slot();
    end
    policy_log_out = N;
    held[44] = 1'b0;
    since = 0;
    worst = 0;
    served = 0;
    foreach (policy_src[g]) begin
      if (policy_cls[g] != cls) continue;
      if (policy_src[g] == leak_src) begin
        served++;
        since = 0;
      end else begin
        since++;
        if (since > worst) worst = since;
      end
    end
    $display("tb_credit_sched: leaked source in class %0d served %0d times, at most %0d grants of its class apart",
             cls, served, worst);
    if (served < 2 || worst > FairEvery * P) begin
      $fatal(1, "share: leaked source waited %0d grants of class %0d", worst, cls);
    end
    settle("leaked count", 1500);
    share_exact = 1'b1;
    cfg.idle_limit = 7'd64;
  endtask

  // Ports whose class-3 cells never launch keep requesting at output 0,
  // while 15 other ports offer 0.06 cells per slot each in random classes.
  // The others' cells must leave the output at their offered rate: at
  // least 0.95 of it in every window of 1,000 slots and 0.99 over 8,000.
  int unsigned held_quiet_seen;
  int unsigned held_wait_seen;
  int unsigned trickle_seen;
  int unsigned refill_seen;
  int unsigned crowded_seen;
  int unsigned full_seen;
  int unsigned took_clear_seen;

  // Place up to four starved ports four apart, up to eight three apart and
  // more two apart, below the others at ports 32 to 46
  function automatic int unsigned starved_port(input int unsigned starved, input int unsigned x);
    return (starved > 8) ? 1 + 2 * x : (starved > 4) ? 5 + 3 * x : 5 + 4 * x;
  endfunction

  task automatic starved_source(input logic [7:0] share_value, input int unsigned starved,
                                input int unsigned lead = 0, input int unsigned launch_every = 0,
                                input int unsigned hold_return = 0);
    int unsigned made;
    int unsigned made_total;
    int unsigned left;
    int unsigned left_total;
    int unsigned prior;
    int unsigned worst;
    int unsigned stuck;
    share = share_value;
    stop_out = '0;

    // Park no idle credits when the others start later, so that the
    // starved ports can take more than half the cap while they are fresh
    if (lead != 0) cfg.idle_limit = 7'd0;
    do_reset();
    run_slots(200);
    for (int x = 0; x < starved; x++) begin
      held[starved_port(starved, x)] = 1'b1;
      repeat (200) new_cell(starved_port(starved, x), 0, 3);
    end
    held_launch_every = launch_every;
    held_return_time = hold_return;
    held_returns = 0;
    $display("tb_credit_sched: starved case, share %0d, %0d starved ports, others start %0d slots later",
             share_value, starved, lead);
    if (launch_every != 0 || hold_return != 0) begin
      $display("tb_credit_sched: starved ports launch one cell in %0d slots, return their credits after %0d",
               launch_every, hold_return);
    end
    run_slots(lead);
    made_total = 0;
    left_total = 0;
    worst = 1000;
    for (int w = -1; w < 8; w++) begin
      made = 0;
      prior = 0;
      for (int p = 32; p < 47; p++) prior += freed_from[p];
      for (int slot = 0; slot < ((w < 0) ? 500 : 1000); slot++) begin
        for (int p = 32; p < 47; p++) begin
          if (rnd(1000) < 60) begin
            new_cell(p, 0, rnd(NUM_CLS));
            made++;
          end
        end
        run_slot();
      end
      left = 0;
      for (int p = 32; p < 47; p++) left += freed_from[p];
      left -= prior;
      stuck = 0;
      for (int x = 0; x < starved; x++) stuck += 32'(dut_share[0][starved_port(starved, x)]);
      if (w < 0) continue;
      made_total += made;
      left_total += left;
      if (left * 1000 / made < worst) worst = left * 1000 / made;
      $display("tb_credit_sched: window %0d: others offered %0d, left %0d, starved ports hold %0d, %0d outstanding, stale total %0d, %0d credit-hold returns",
               w, made, left, stuck, u_dut.outstanding[0],
               u_dut.g_out[0].u_out.u_issue_check.stale_total_before, held_returns);
    end
    $display("tb_credit_sched: starved case, share %0d, %0d starved ports: others' cells left at %0d per mille of offered over 8,000 slots, worst window %0d",
             share_value, starved, left_total * 1000 / made_total, worst);
    if (worst < 950 || left_total * 1000 < made_total * 990) begin
      $fatal(1, "starved case, share %0d, %0d starved ports: other sources held back by the starved ports",
             share_value, starved);
    end
    foreach (held[p]) held[p] = 1'b0;
    held_launch_every = 0;
    held_return_time = 0;

    // Drain the starved ports' cells at one per slot
    settle("starved source", (starved > 8) ? 1000 + 200 * starved : 2000);
    if (lead != 0) cfg.idle_limit = 7'd64;
  endtask

  // A count left 40 high by cells dropped in the OM makes a quiet source
  // look starved. Its later cells must still get credits and leave while
  // other sources load the output.
  task automatic held_leak();
    int unsigned leak_src;
    int unsigned prior;
    leak_src = 9;
    share_exact = 1'b0;
    share = 8'd8;
    stop_out = '0;
    do_reset();
    om_drops[0] = 40;
    repeat (40) new_cell(leak_src, 0, 2);
    run_slots(400);
    // The count may also hold an idle credit parked since
    if (dut_share[0][leak_src] < 40 || dut_share[0][leak_src] > 41) begin
      $fatal(1, "held leak: share count of source %0d is %0d, want 40 or 41", leak_src,
             dut_share[0][leak_src]);
    end
    prior = freed_from[leak_src];
    repeat (20) new_cell(leak_src, 0, 1);
    for (int slot = 0; slot < 3000; slot++) begin
      for (int p = 32; p < 47; p++) if (rnd(1000) < 50) new_cell(p, 0, rnd(NUM_CLS));
      run_slot();
    end
    $display("tb_credit_sched: leaked source sent 20 cells after its count leaked, %0d left the output",
             freed_from[leak_src] - prior);
    if (freed_from[leak_src] - prior != 20) $fatal(1, "held leak: cells of a leaked source stuck");
    settle("held leak", 1500);
    share_exact = 1'b1;
  endtask

  // Every source holds an idle credit at every output and no port is
  // starved, so the stale counts must never hold a source back
  task automatic idle_stale();
    int unsigned crowded_before[N];
    int unsigned crowded_holds;
    int unsigned peak;
    share = 8'd8;
    stop_out = '0;
    do_reset();
    run_slots(1200);
    for (int d = 0; d < num_outs; d++) begin
      int unsigned holders;
      holders = 0;
      for (int p = 0; p < num_ports; p++) holders += holding(p, d);
      if (holders != P) $fatal(1, "idle stale: output %0d has %0d idle credits parked, want %0d", d, holders, P);
    end
    crowded_before[0] = u_dut.g_out[0].u_out.u_issue_check.held_crowded;
    crowded_before[1] = u_dut.g_out[1].u_out.u_issue_check.held_crowded;
    crowded_before[2] = u_dut.g_out[2].u_out.u_issue_check.held_crowded;
    crowded_before[3] = u_dut.g_out[3].u_out.u_issue_check.held_crowded;
    crowded_before[4] = u_dut.g_out[4].u_out.u_issue_check.held_crowded;
    crowded_before[5] = u_dut.g_out[5].u_out.u_issue_check.held_crowded;
    crowded_before[6] = u_dut.g_out[6].u_out.u_issue_check.held_crowded;
    crowded_before[7] = u_dut.g_out[7].u_out.u_issue_check.held_crowded;

    // Random traffic at about 0.3, then 0.9 cells per slot per output
    traffic_on = 1'b1;
    load_pct = 37;
    run_slots(2000);
    load_pct = 112;
    run_slots(2000);
    traffic_on = 1'b0;
    crowded_holds = u_dut.g_out[0].u_out.u_issue_check.held_crowded - crowded_before[0]
        + u_dut.g_out[1].u_out.u_issue_check.held_crowded - crowded_before[1]
        + u_dut.g_out[2].u_out.u_issue_check.held_crowded - crowded_before[2]
        + u_dut.g_out[3].u_out.u_issue_check.held_crowded - crowded_before[3]
        + u_dut.g_out[4].u_out.u_issue_check.held_crowded - crowded_before[4]
        + u_dut.g_out[5].u_out.u_issue_check.held_crowded - crowded_before[5]
        + u_dut.g_out[6].u_out.u_issue_check.held_crowded - crowded_before[6]
        + u_dut.g_out[7].u_out.u_issue_check.held_crowded - crowded_before[7];
    peak = u_dut.g_out[0].u_out.u_issue_check.stale_total_peak;
    $display("tb_credit_sched: idle stale: %0d source-slots held for stale credits, stale total of output 0 at most %0d since the reset",
             crowded_holds, peak);
    if (crowded_holds != 0) $fatal(1, "idle stale: sources held for stale credits with every idle credit parked");
    settle("idle stale", 1500);
  endtask

  // Two or four ports take class-3 credits at output 0 at 1.2 cells per
  // slot in all for 2,000 slots, then stop launching with their requests
  // still pending and return what they hold after 4,096 slots. In the
  // stray cases each of them launches one more cell at two given slots
  // after the stop. Ports 32 to 46 start offering 0.06 cells per slot each
  // some slots after the stop, and from 500 slots after their start at
  // least 0.95 of the cells offered in every window of 1,000 slots, and
  // 0.99 of those offered over the four windows, must be served.
  //
  // A cell counts as served when it leaves the output by the end of its
  // window (or of the four windows) plus FlowAllowance slots. The allowance
  // is for the cells still on their way at the end, which an ideal output
  // has too: from its offer a cell needs a request, a credit, a launch and
  // 30 slots to the OM before it can leave. The others keep offering
  // through the allowance, so their last cells are served under load.
  localparam int unsigned FlowSlots = 2000;
  localparam int unsigned FlowWindows = 4;
  localparam int unsigned FlowWindowSlots = 1000;
  localparam int unsigned FlowAllowance = 200;
  int unsigned flow_misses = 0;

  task automatic starved_flow(input logic [7:0] share_value, input int unsigned flows,
                              input int unsigned start, input int unsigned stray_first = 0,
                              input int unsigned stray_second = 0);
    int unsigned made[FlowWindows];
    int unsigned served[FlowWindows];
    int unsigned made_total;
    int unsigned served_total;
    int unsigned window_end[FlowWindows];
    int unsigned window_stuck[FlowWindows];
    int unsigned window_out[FlowWindows];
    int unsigned window_stale[FlowWindows];
    int unsigned worst;
    int unsigned stuck;
    int unsigned stuck_stop;
    int unsigned stuck_start;
    int unsigned stuck_peak;
    int unsigned waiting;
    int unsigned others_held;
    int unsigned clears_before;
    int unsigned span_end;
    int unsigned delay_sum;
    int unsigned delay_max;
    int unsigned delay_count;
    string takes;
    share = share_value;
    stop_out = '0;

    // Park no idle credits, because the idle credits of 64 ports would
    // hold half the cap and leave the stopped flows too little to take.
    // Cells take 30 slots from launch to the OM, which gives a credit
    // turnaround of about 40 slots, near that of the fabric with empty VOMQs.
    cfg.idle_limit = 7'd0;
    cell_lat = 30;
    do_reset();
    run_slots(200);
    $display("tb_credit_sched: starved flow case, share %0d, %0d ports, others start %0d slots after the stop",
             share_value, flows, start);

    // Overload output 0 from the flowing ports
    for (int slot = 0; slot < FlowSlots; slot++) begin
      for (int x = 0; x < flows; x++) begin
        if (rnd(1000) < 1200 / flows) new_cell(starved_port(flows, x), 0, 3);
      end
      run_slot();
    end

    // Stop their launches and keep their requests
    stuck_stop = 0;
    waiting = 0;
    for (int x = 0; x < flows; x++) begin
      held[starved_port(flows, x)] = 1'b1;
      stuck_stop += 32'(dut_share[0][starved_port(flows, x)]);
      waiting += wait_cells[starved_port(flows, x)][0][3];
    end
    stop_slot = slot_now + 1;
    stopped_take.delete();
    if (stray_first != 0) stray_slot.push_back(stop_slot + stray_first);
    if (stray_second != 0) stray_slot.push_back(stop_slot + stray_second);
    held_launch_every = 0;
    held_return_time = 4096;
    held_returns = 0;
    $display("tb_credit_sched: at the stop the flowing ports hold %0d credits and %0d cells wait for one",
             stuck_stop, waiting);
    if (stray_slot.size() != 0) begin
      $display("tb_credit_sched: each stopped port launches one more cell %0d and %0d slots after the stop",
               stray_first, stray_second);
    end
    stuck_peak = stuck_stop;
    for (int slot = 0; slot < start; slot++) begin
      run_slot();
      stuck = 0;
      for (int x = 0; x < flows; x++) stuck += 32'(dut_share[0][starved_port(flows, x)]);
      if (stuck > stuck_peak) stuck_peak = stuck;
    end
    stuck_start = 0;
    for (int x = 0; x < flows; x++) stuck_start += 32'(dut_share[0][starved_port(flows, x)]);

    // Offer the others' cells, a first window unmeasured, and go on
    // offering through the allowance after the last window
    others_held = 0;
    clears_before = u_dut.g_out[0].u_out.u_issue_check.took_clears;
    for (int w = -1; w <= int'(FlowWindows); w++) begin
      int unsigned length;
      int tracked;
      length = (w < 0) ? 500 : (w == int'(FlowWindows)) ? FlowAllowance : FlowWindowSlots;
      tracked = (w < 0 || w == int'(FlowWindows)) ? -1 : w;
      for (int slot = 0; slot < length; slot++) begin
        for (int p = 32; p < 47; p++) begin
          if (rnd(1000) < 60) offer_cell(p, rnd(NUM_CLS), tracked);
        end
        run_slot();
        stuck = 0;
        for (int x = 0; x < flows; x++) stuck += 32'(dut_share[0][starved_port(flows, x)]);
        if (stuck > stuck_peak) stuck_peak = stuck;
        if (w < int'(FlowWindows)) begin
          for (int p = 32; p < 47; p++) others_held += u_dut.g_out[0].u_out.u_issue_check.held[p];
        end
      end
      if (w >= 0 && w < int'(FlowWindows)) begin
        window_end[w] = slot_now;
        window_stuck[w] = stuck;
        window_out[w] = u_dut.outstanding[0];
        window_stale[w] = u_dut.g_out[0].u_out.u_issue_check.stale_total_before;
      end
    end

    // Count the cells served by the end of their window, or of the span,
    // plus the allowance
    foreach (made[w]) begin
      made[w] = 0;
      served[w] = 0;
    end
    made_total = 0;
    served_total = 0;
    delay_sum = 0;
    delay_max = 0;
    delay_count = 0;
    span_end = window_end[FlowWindows-1] + FlowAllowance;
    foreach (cell_window[id]) begin
      int w;
      w = cell_window[id];
      if (w < 0) continue;
      made[w]++;
      made_total++;
      if (cell_left_slot[id] >= 0 && cell_left_slot[id] <= int'(window_end[w] + FlowAllowance)) begin
        served[w]++;
      end
      if (cell_left_slot[id] >= 0 && cell_left_slot[id] <= int'(span_end)) served_total++;
      if (cell_left_slot[id] >= 0) begin
        int unsigned delay;
        delay = 32'(cell_left_slot[id] - cell_made_slot[id]);
        delay_sum += delay;
        delay_count++;
        if (delay > delay_max) delay_max = delay;
      end
    end
    worst = 1000;
    foreach (made[w]) begin
      if (served[w] * 1000 / made[w] < worst) worst = served[w] * 1000 / made[w];
      $display("tb_credit_sched: window %0d: others offered %0d, %0d served by %0d slots after its end, flowing ports hold %0d, %0d outstanding, stale total %0d at its end",
               w, made[w], served[w], FlowAllowance, window_stuck[w], window_out[w], window_stale[w]);
    end
    takes = "";
    for (int i = (stopped_take.size() > 4) ? stopped_take.size() - 4 : 0; i < stopped_take.size(); i++) begin
      takes = {takes, $sformatf(" %0d", stopped_take[i])};
    end
    $display("tb_credit_sched: starved flow case, share %0d, %0d ports, others start %0d slots after the stop: others' cells served at %0d per mille of offered over %0d slots, worst window %0d",
             share_value, flows, start, served_total * 1000 / made_total,
             FlowWindows * FlowWindowSlots, worst);
    $display("tb_credit_sched: starved flow case: others' cells left %0d slots after their offer on average, %0d at most",
             (delay_count == 0) ? 0 : delay_sum / delay_count, delay_max);
    $display("tb_credit_sched: starved flow case, share %0d, %0d ports, others start %0d slots after the stop: flowing ports hold %0d credits at the stop, %0d at the others' start, %0d at most",
             share_value, flows, start, stuck_stop, stuck_start, stuck_peak);
    $display("tb_credit_sched: starved flow case: %0d takes of the stopped ports after the stop, the last%s slots after it",
             stopped_take.size(), takes);
    $display("tb_credit_sched: starved flow case: others held back in %0d source-slots, recent takes cleared %0d times at output 0",
             others_held, u_dut.g_out[0].u_out.u_issue_check.took_clears - clears_before);

    // Record a miss and go on, so that every case of the part reports its
    // figures, and fail the part at its end
    if (worst < 950 || served_total * 1000 < made_total * 990) begin
      $display("tb_credit_sched: starved flow case, share %0d, %0d ports, others start %0d slots after the stop: FAILED, other sources held back",
               share_value, flows, start);
      flow_misses++;
    end
    foreach (held[p]) held[p] = 1'b0;
    held_return_time = 0;
    stray_slot.delete();

    // Drain the stopped flows' cells at one per slot
    settle("starved flow", 2000);
    cfg.idle_limit = 7'd64;
    cell_lat = CellLat;
  endtask

  // Cases of the run, in their order. Each starts with a reset of its own.
  typedef enum int {
    CASE_PLANE,
    CASE_RANGE,
    CASE_TWO_FIELDS,
    CASE_BOUND_WRAP,
    CASE_IDLE_LIMIT,
    CASE_POLICY,
    CASE_CAP32,
    CASE_PACING,
    CASE_RANDOM,
    CASE_SHARE,
    CASE_SATURATION,
    CASE_CLASS_PAIR,
    CASE_LEAK2,
    CASE_LEAK0,
    CASE_STARVED8,
    CASE_STARVED0,
    CASE_STARVED_PAIR,
    CASE_HELD_LEAK,
    CASE_RANDOM_SHARE,
    CASE_STARVED4_8,
    CASE_STARVED4_0,
    CASE_STARVED3_8,
    CASE_STARVED3_0,
    CASE_STARVED_LEAD,
    CASE_IDLE_STALE,
    CASE_STARVED_LAUNCH8,
    CASE_STARVED_LAUNCH0,
    CASE_STARVED_RETURN8,
    CASE_STARVED_RETURN0,
    CASE_STARVED_MANY8_8,
    CASE_STARVED_MANY8_0,
    CASE_STARVED_MANY15_8,
    CASE_STARVED_MANY15_0,
    CASE_FLOW2_AT0_8,
    CASE_FLOW2_AT50_8,
    CASE_FLOW2_AT100_8,
    CASE_FLOW2_AT200_8,
    CASE_FLOW2_AT400_8,
    CASE_FLOW4_AT0_8,
    CASE_FLOW4_AT50_8,
    CASE_FLOW4_AT100_8,
    CASE_FLOW4_AT200_8,
    CASE_FLOW4_AT400_8,
    CASE_FLOW2_AT0_0,
    CASE_FLOW2_AT50_0,
    CASE_FLOW2_AT100_0,
    CASE_FLOW2_AT200_0,
    CASE_FLOW2_AT400_0,
    CASE_FLOW4_AT0_0,
    CASE_FLOW4_AT50_0,
    CASE_FLOW4_AT100_0,
    CASE_FLOW4_AT200_0,
    CASE_FLOW4_AT400_0,
    CASE_STRAY2_AT100_8,
    CASE_STRAY2_AT400_8,
    CASE_STRAY2_AT100_0,
    CASE_STRAY2_AT400_0,
    CASE_COUNT
  } case_e;

  // Give each case a random state of its own, so that a part run alone
  // sees the same stimulus as a run of every case
  localparam logic [63:0] CaseSeed[CASE_COUNT] = '{
      64'h9E37_79B9_7F4A_7C15,
      64'hD607_9136_73B7_5635,
      64'hA9F5_619A_FB61_ADDF,
      64'hB4F3_3EE2_A719_DAA3,
      64'hFA01_73E5_904C_79EC,
      64'h7A2B_419D_AF67_1DFD,
      64'h9371_CAC6_FA1B_1108,
      64'h44CC_CA97_5DC3_EEE1,
      64'h0AB0_4A67_74D9_B572,
      64'h6545_2E3C_E6EC_5D89,
      64'hC02C_1E21_7826_1FA2,
      64'h4B96_660B_DBDB_4F19,
      64'h94A8_7783_12B7_B11D,
      64'h68CC_D3D5_1807_8838,
      64'h9CA5_4DA5_7ABB_110A,
      64'h166D_81B3_ED74_7EA2,
      64'h56A4_664F_A58E_FA33,
      64'h78CD_5E18_3085_1CA8,
      64'hF744_957A_B160_FCEB,
      64'h3C6E_F372_FE94_F82B,
      64'hA54F_F53A_5F1D_36F1,
      64'h510E_527F_ADE6_82D1,
      64'h9B05_688C_2B3E_6C1F,
      64'h1F83_D9AB_FB41_BD6B,
      64'h5BE0_CD19_137E_2179,
      64'hC3A5_C85C_97CB_3127,
      64'h2545_F491_4F6C_DD1D,
      64'h8C3D_2B1F_60A7_E945,
      64'hD1B5_4A32_D192_ED03,
      64'h6A09_E667_BB67_AE85,
      64'h3C6E_F372_A54F_F53A,
      64'h510E_527F_9B05_688C,
      64'h1F83_D9AB_5BE0_CD19,
      64'h09DE_493C_B23B_C33F,
      64'h24D8_F59B_7668_5EB0,
      64'hABF1_B2CC_CAFE_18A6,
      64'h7404_994B_7F8E_9BE6,
      64'h04E7_839A_6EB1_939D,
      64'h5F53_9FDF_DA2F_F275,
      64'h8C07_E2F2_C15C_F362,
      64'h6F1F_64D8_2D1A_0EC6,
      64'hD9D2_1B78_D1F9_1FE2,
      64'h6038_2749_1882_291E,
      64'h832E_D5A2_7EF8_20F2,
      64'hC5B5_6308_98E3_FA6B,
      64'h81B5_459D_933D_2E8D,
      64'h607E_1043_0C86_944A,
      64'h0FAB_2FC6_F120_0FB8,
      64'hD6CF_2A6D_4BD1_4678,
      64'hE385_13B9_85B2_9F9F,
      64'h1A60_FCFC_DB0E_D046,
      64'h9599_A76B_EECB_A656,
      64'hADE3_0FA0_1816_D844,
      64'h4CC5_D4BE_CB3E_42B6,
      64'h597F_299C_FC65_7E2A,
      64'h5FCB_6FAB_3AD6_FAEC,
      64'h6C44_198C_4A47_5817
  };

  // Parts that make runs side by side, each a list of cases in run order
  function automatic bit in_part(input string part, input case_e c);
    case (part)
      "all": return 1'b1;
      "plane": return c inside {CASE_PLANE, CASE_RANGE, CASE_TWO_FIELDS, CASE_IDLE_LIMIT, CASE_STARVED3_0};
      "wrap": return c inside {CASE_BOUND_WRAP, CASE_CAP32, CASE_STARVED_LEAD};
      "policy": return c inside {CASE_POLICY, CASE_SHARE, CASE_SATURATION, CASE_STARVED4_8};
      "pacing": return c inside {CASE_PACING, CASE_IDLE_STALE};
      "random": return c inside {CASE_RANDOM, CASE_STARVED3_8};
      "class": return c inside {CASE_CLASS_PAIR, CASE_STARVED4_0};
      "leak": return c == CASE_LEAK0;
      "leak2": return c == CASE_LEAK2;
      "starved8": return c == CASE_STARVED8;
      "starved0": return c == CASE_STARVED0;
      "starved-pair": return c == CASE_STARVED_PAIR;
      "starved-launch": return c inside {CASE_STARVED_LAUNCH8, CASE_STARVED_LAUNCH0};
      "starved-return": return c inside {CASE_STARVED_RETURN8, CASE_STARVED_RETURN0};
      "starved-many": return c inside {CASE_STARVED_MANY8_8, CASE_STARVED_MANY8_0,
                                       CASE_STARVED_MANY15_8, CASE_STARVED_MANY15_0};
      "held": return c inside {CASE_HELD_LEAK, CASE_RANDOM_SHARE};
      "starved-flow8": return (c >= CASE_FLOW2_AT0_8 && c <= CASE_FLOW4_AT400_8)
                              || c inside {CASE_STRAY2_AT100_8, CASE_STRAY2_AT400_8};
      "starved-flow0": return (c >= CASE_FLOW2_AT0_0 && c <= CASE_FLOW4_AT400_0)
                              || c inside {CASE_STRAY2_AT100_0, CASE_STRAY2_AT400_0};
      default: return 1'b0;
    endcase
  endfunction

  // Settings that a case finds when the cases before it have run
  task automatic case_settings(input logic [7:0] cap, input logic [6:0] idle,
                               input logic [7:0] interval, input logic [2:0][7:0] weight,
                               input logic [7:0] share_value);
    cfg.credit_cap = cap;
    cfg.idle_limit = idle;
    cfg.resync_interval = interval;
    cfg.credit_weight = weight;
    share = share_value;
    share_exact = 1'b1;
    stop_out = '0;
    policy_log_out = N;
  endtask

  // The cases of the part run one after another, each in its own process
  // once it has the turn
  string part;
  case_e turn = CASE_COUNT;
  bit all_done = 1'b0;
  int unsigned cases_run = 0;
  int unsigned quiet_before;
  int unsigned full_before;
  int unsigned refill_before;
  int unsigned wait_before;
  int unsigned trickle_before;
  int unsigned crowded_before;
  int unsigned took_clear_before;

  function automatic void pass_turn(input int after);
    for (int c = after + 1; c < CASE_COUNT; c++) begin
      if (in_part(part, case_e'(c))) begin
        turn = case_e'(c);
        return;
      end
    end
    turn = CASE_COUNT;
    all_done = 1'b1;
  endfunction

  function automatic void case_start(input case_e c);
    $display("tb_credit_sched: case %s", c.name());
    rng_state = CaseSeed[c];
    quiet_before = u_dut.g_out[0].u_out.u_issue_check.held_quiet;
    wait_before = u_dut.g_out[0].u_out.u_issue_check.held_waits;
    trickle_before = u_dut.g_out[0].u_out.u_issue_check.trickle_grants;
    refill_before = u_dut.g_out[0].u_out.u_issue_check.refill_grants;
    crowded_before = u_dut.g_out[0].u_out.u_issue_check.held_crowded;
    full_before = u_dut.g_out[0].u_out.u_issue_check.held_full;
    took_clear_before = u_dut.g_out[0].u_out.u_issue_check.took_clears;
  endfunction

  function automatic void case_end(input case_e c);
    // add up the held-back counts of the starved cases
    if (c inside {CASE_STARVED8, CASE_STARVED0, CASE_STARVED_PAIR, CASE_HELD_LEAK, CASE_STARVED4_8,
                  CASE_STARVED4_0, CASE_STARVED3_8, CASE_STARVED3_0, CASE_STARVED_LEAD,
                  CASE_STARVED_LAUNCH8, CASE_STARVED_LAUNCH0, CASE_STARVED_RETURN8,
                  CASE_STARVED_RETURN0, CASE_STARVED_MANY8_8, CASE_STARVED_MANY8_0,
                  CASE_STARVED_MANY15_8, CASE_STARVED_MANY15_0}
        || (c >= CASE_FLOW2_AT0_8 && c <= CASE_STRAY2_AT400_0)) begin
      held_quiet_seen += u_dut.g_out[0].u_out.u_issue_check.held_quiet - quiet_before;
      held_wait_seen += u_dut.g_out[0].u_out.u_issue_check.held_waits - wait_before;
      trickle_seen += u_dut.g_out[0].u_out.u_issue_check.trickle_grants - trickle_before;
      refill_seen += u_dut.g_out[0].u_out.u_issue_check.refill_grants - refill_before;
      crowded_seen += u_dut.g_out[0].u_out.u_issue_check.held_crowded - crowded_before;
      full_seen += u_dut.g_out[0].u_out.u_issue_check.held_full - full_before;
      took_clear_seen += u_dut.g_out[0].u_out.u_issue_check.took_clears - took_clear_before;
    end

    // The cases up to the random traffic run with the share off and give
    // the grants they gave before it existed. A part runs its cases in
    // order, so the counts must still be zero.
    if (c <= CASE_RANDOM) begin
      if (tally(tally_over) != 0 || tally(tally_swap) != 0 || tally(tally_fair) != 0) begin
        $fatal(1, "the share acted while it was off");
      end
    end
    cases_run++;
    pass_turn(c);
  endfunction

  int unsigned srcs[NUM_CLS][$];
  int unsigned first_class0;

  initial begin
    wait (turn == CASE_PLANE);
    case_start(CASE_PLANE);
    case_settings(8'd128, 7'd64, 8'd4, {8'd1, 8'd1, 8'd1}, 8'd0);
    do_reset();

    // Idle credits park at every source up to half the cap
    run_slots(1200);
    for (int d = 0; d < num_outs; d++) begin
      int unsigned holders;
      holders = 0;
      for (int p = 0; p < num_ports; p++) holders += int'(issued_park[p][d] != 0);
      if (holders != idle_cap())
        $fatal(1, "output %0d parked %0d idle credits, want %0d", d, holders, idle_cap());
    end
    settle("idle parking", 400);

    // Faulty words are discarded and counted
    for (int w = 0; w < 2; w++) begin
      fault_word(F_TWO_BITS, w);
      fault_word(F_SRC, w);
      fault_word(F_STATE, w);
      fault_word(F_GROUP, w);
      fault_word(F_UNUSED, w);
      fault_word(F_EPOCH, w);
      fault_word(F_ZERO, w);
      fault_word(F_GROUP0_DELTA, w);
      fault_word(F_ABS_NONE, w);
      fault_word(F_CLASH, w);
    end
    $display("tb_credit_sched: %0d faulty words discarded and counted", err_seen);
    settle("faulty words", 800);

    // Idle-credited drop, return race and range checks
    drop_idle_cell(1, 2);
    return_race(4, 1);
    case_end(CASE_PLANE);
  end

  initial begin
    wait (turn == CASE_RANGE);
    case_start(CASE_RANGE);
    case_settings(8'd128, 7'd64, 8'd4, {8'd1, 8'd1, 8'd1}, 8'd0);

    // A field carries 15 at most, so five idle credits keep the outstanding
    // count low enough for one field to pass it
    cfg.idle_limit = 7'd5;
    do_reset();
    range_error("returned change above the outstanding count", 7, 5, 0);
    range_error("idle use without an idle credit", 8, 3, 1);
    range_error("idle return without an idle credit", 9, 6, 1);
    cfg.idle_limit = 7'd64;
    cfg.credit_cap = 8'd16;
    do_reset();
    run_slots(400);
    // The crafted return exceeds what its port holds, so the share count
    // is clamped
    share_exact = 1'b0;
    sum_bound();
    share_exact = 1'b1;
    cfg.credit_cap = 8'd128;
    case_end(CASE_RANGE);
  end

  initial begin
    wait (turn == CASE_TWO_FIELDS);
    case_start(CASE_TWO_FIELDS);
    case_settings(8'd128, 7'd64, 8'd4, {8'd1, 8'd1, 8'd1}, 8'd0);

    // Two fields of one word on one counter, without absolute words to repair
    cfg.idle_limit = 7'd0;
    cfg.resync_interval = 8'd255;
    do_reset();
    repeat (23) new_cell(11, 4, 3);
    run_slots(60);
    if (same_group_words == 0) $fatal(1, "no word carried one group in both fields");
    if (issued_grant[11][4][3] != 23 || wait_cells[11][4][3] != 0) begin
      $fatal(1, "two-field requests: %0d granted, want 23", issued_grant[11][4][3]);
    end
    $display("tb_credit_sched: 23 requests in two fields of one word granted in full");

    // Single-bit errors are corrected, counted and applied
    fault_all = 1'b1;
    repeat (9) new_cell(17, 1, 0);
    run_slots(60);
    fault_all = 1'b0;
    if (issued_grant[17][1][0] != 9) begin
      $fatal(1, "corrected words: %0d granted, want 9", issued_grant[17][1][0]);
    end
    $display("tb_credit_sched: %0d words with one bit flipped corrected and applied", corr_sent);
    settle("corrected words", 200);
    cfg.resync_interval = 8'd4;
    case_end(CASE_TWO_FIELDS);
  end

  // Returned bound across the 12-bit wrap, without idle credits
  initial begin
    wait (turn == CASE_BOUND_WRAP);
    case_start(CASE_BOUND_WRAP);
    case_settings(8'd128, 7'd0, 8'd4, {8'd1, 8'd1, 8'd1}, 8'd0);
    do_reset();
    bound_wrap(9, 6, 1);
    cfg.idle_limit = 7'd64;
    case_end(CASE_BOUND_WRAP);
  end

  // Idle limit below half the cap
  initial begin
    wait (turn == CASE_IDLE_LIMIT);
    case_start(CASE_IDLE_LIMIT);
    case_settings(8'd128, 7'd64, 8'd4, {8'd1, 8'd1, 8'd1}, 8'd0);
    cfg.idle_limit = 7'd5;
    do_reset();
    run_slots(300);
    for (int d = 0; d < num_outs; d++) begin
      int unsigned holders;
      holders = 0;
      for (int p = 0; p < num_ports; p++) holders += holding(p, d);
      if (holders != 5) $fatal(1, "output %0d holds %0d idle credits, want 5", d, holders);
    end
    settle("idle limit", 200);
    case_end(CASE_IDLE_LIMIT);
  end

  initial begin
    wait (turn == CASE_POLICY);
    case_start(CASE_POLICY);
    case_settings(8'd128, 7'd5, 8'd4, {8'd1, 8'd1, 8'd1}, 8'd0);

    // Class policy, weights and round-robin over sources
    cfg.idle_limit = 7'd64;
    cfg.credit_weight = {8'd3, 8'd2, 8'd1};
    stop_out = '1;
    do_reset();
    srcs[1] = '{3, 12};
    srcs[2] = '{5, 20, 33};
    srcs[3] = '{7};
    for (int c = 1; c < num_cls; c++) begin
      foreach (srcs[c][x]) repeat (60) new_cell(srcs[c][x], 0, c);
    end
    run_slots(100);
    policy_log_out = 0;
    stop_out[0] = 1'b0;
    run_slots(80);
    check_policy(70, cfg.credit_weight, srcs);
    $display("tb_credit_sched: weighted classes and source round-robin match for 70 grants");

    // Strict class 0 takes over while it has requests
    policy_cls.delete();
    policy_src.delete();
    repeat (24) new_cell(40, 0, 0);
    run_slots(60);
    first_class0 = 0;
    while (first_class0 < policy_cls.size() && policy_cls[first_class0] != 0) first_class0++;
    for (int g = 0; g < 24; g++) begin
      if (policy_cls[first_class0+g] != 0 || policy_src[first_class0+g] != 40) begin
        $fatal(1, "class 0 grant %0d went to class %0d source %0d", g, policy_cls[first_class0+g],
               policy_src[first_class0+g]);
      end
    end
    $display("tb_credit_sched: class 0 served strictly for 24 grants");
    policy_log_out = N;
    settle("class policy", 1200);

    // Stopped output issues nothing
    cfg.credit_weight = {8'd1, 8'd1, 8'd1};
    stop_out = 8'b0000_0100;
    traffic_on = 1'b1;
    load_pct = 60;
    run_slots(300);
    for (int p = 0; p < num_ports; p++)
    for (int d = 0; d < num_outs; d++)
    for (int c = 0; c < num_cls; c++) begin
      if (d == 2 && issued_grant[p][d][c] != 0) begin
        $fatal(1, "stopped output 2 granted credits");
      end
    end
    settle("stop", 2000);
    case_end(CASE_POLICY);
  end

  // A cap of 32, and a source without an idle credit still moves
  initial begin
    wait (turn == CASE_CAP32);
    case_start(CASE_CAP32);
    case_settings(8'd128, 7'd64, 8'd4, {8'd1, 8'd1, 8'd1}, 8'd0);
    cfg.credit_cap = 8'd32;
    do_reset();
    run_slots(400);
    flow_src = 60;
    flow_out = 3;
    flow_cls = 2;
    if (holding(flow_src, flow_out) != 0) $fatal(1, "flow source already holds an idle credit");
    flow_cells = 100;
    run_slots(500);
    if (wait_cells[60][3][2] + ready_cells[60][3][2] + idle_cells[60][3][2] > 8) begin
      $fatal(1, "flow from a source without an idle credit is stuck, %0d waiting",
             wait_cells[60][3][2]);
    end
    settle("cap 32 flow", 1500);
    case_end(CASE_CAP32);
  end

  // Credits follow a slow egress
  // Outputs 0 to 2 drain at 30, 60 and 90 percent against 0.88 cells per
  // slot offered, so their credits must settle at the drain rate, while
  // the others run unpaced.
  initial begin
    wait (turn == CASE_PACING);
    case_start(CASE_PACING);
    case_settings(8'd32, 7'd64, 8'd4, {8'd1, 8'd1, 8'd1}, 8'd0);
    cfg.credit_cap = 8'd128;
    do_reset();
    eg_ready_pct[0] = 30;
    eg_ready_pct[1] = 60;
    eg_ready_pct[2] = 90;
    traffic_on = 1'b1;
    load_pct = 110;
    run_slots(1000);
    begin
      int unsigned issued_start[N];
      int unsigned drained_start[N];
      int unsigned slots_paced;
      slots_paced = 3000;
      for (int d = 0; d < num_outs; d++) begin
        issued_start[d]  = out_issued[d];
        drained_start[d] = eg_drained[d];
      end
      run_slots(slots_paced);
      for (int d = 0; d < num_outs; d++) begin
        int issued_window;
        int drained_window;
        issued_window  = int'(out_issued[d] - issued_start[d]);
        drained_window = int'(eg_drained[d] - drained_start[d]);
        $display("tb_credit_sched: output %0d at %0d percent egress: %0d credits, %0d cells drained in %0d slots",
                 d, eg_ready_pct[d], issued_window, drained_window, slots_paced);
        if (d < 3) begin
          if (issued_window > drained_window + 2 * int'(EgCells) ||
              issued_window + 2 * int'(EgCells) < drained_window) begin
            $fatal(1, "output %0d credits do not follow its egress", d);
          end
          if (drained_window * 100 < int'(slots_paced * eg_ready_pct[d]) * 97 / 100) begin
            $fatal(1, "output %0d egress starved: %0d cells in %0d slots", d, drained_window,
                   slots_paced);
          end
        end else if (issued_window * 100 < int'(slots_paced) * 80) begin
          $fatal(1, "unpaced output %0d issued only %0d credits", d, issued_window);
        end
      end
    end
    settle("egress pacing", 3000);
    $display("tb_credit_sched: pacing tokens checked %0d times, empty in %0d", token_checks,
             token_empty_slots);
    case_end(CASE_PACING);
  end

  // Random traffic with corrupted and lost words, returns, stops and cap changes
  initial begin
    wait (turn == CASE_RANDOM);
    case_start(CASE_RANDOM);
    case_settings(8'd128, 7'd64, 8'd4, {8'd1, 8'd1, 8'd1}, 8'd0);
    cfg.credit_cap = 8'd128;
    cfg.credit_weight = {8'd2, 8'd5, 8'd1};
    cfg.resync_interval = 8'd3;
    do_reset();
    traffic_on = 1'b1;
    load_pct = 110;
    req_err_pct = 2;
    crd_drop_pct = 1;
    ret_pct = 2;
    eg_ready_pct[1] = 50;
    eg_ready_pct[6] = 80;
    for (int phase = 0; phase < 8; phase++) begin
      run_slots(500);
      case (phase)
        1: cfg.credit_cap = 8'd32;
        3: cfg.credit_cap = 8'd100;
        4: stop_out = 8'b1001_0000;
        5: stop_out = '0;
        6: cfg.credit_cap = 8'd8;
        default: ;
      endcase
      $display("tb_credit_sched: random phase %0d, cap %0d, %0d cells made, %0d freed, %0d grants",
               phase, cfg.credit_cap, cells_made, cells_freed, grants_seen);
    end
    cfg.credit_cap = 8'd128;
    // keep the lanes driven while the last counts come in
    settle("random traffic", 2000);
    run_slots(4);
    if (err_seen != err_sent)
      $fatal(1, "plane errors counted %0d, injected %0d", err_seen, err_sent);
    if (corr_seen != corr_sent)
      $fatal(1, "corrected words counted %0d, injected %0d", corr_seen, corr_sent);
    $display("tb_credit_sched: %0d discarded and %0d corrected words counted", err_seen, corr_seen);
    case_end(CASE_RANDOM);
  end

  // Random traffic with the share, changed to 0, 1 and back under traffic
  initial begin
    wait (turn == CASE_RANDOM_SHARE);
    case_start(CASE_RANDOM_SHARE);
    case_settings(8'd128, 7'd64, 8'd3, {8'd1, 8'd1, 8'd1}, 8'd8);
    share = 8'd8;
    cfg.credit_cap = 8'd128;
    cfg.credit_weight = {8'd2, 8'd5, 8'd1};
    cfg.resync_interval = 8'd3;
    do_reset();
    traffic_on = 1'b1;
    load_pct = 110;
    req_err_pct = 2;
    crd_drop_pct = 1;
    ret_pct = 2;
    eg_ready_pct[1] = 50;
    eg_ready_pct[6] = 80;
    for (int phase = 0; phase < 6; phase++) begin
      run_slots(500);
      case (phase)
        0: share = 8'd0;
        1: share = 8'd1;
        2: cfg.credit_cap = 8'd32;
        3: share = 8'd8;
        4: cfg.credit_cap = 8'd100;
        default: ;
      endcase
      $display("tb_credit_sched: random phase %0d with the share, share %0d, cap %0d, %0d cells made, %0d grants",
               phase, share, cfg.credit_cap, cells_made, grants_seen);
    end
    cfg.credit_cap = 8'd128;
    settle("random traffic with the share", 2000);
    run_slots(4);
    if (err_seen != err_sent)
      $fatal(1, "plane errors counted %0d, injected %0d", err_seen, err_sent);
    if (corr_seen != corr_sent)
      $fatal(1, "corrected words counted %0d, injected %0d", corr_seen, corr_sent);
    case_end(CASE_RANDOM_SHARE);
  end

  // Share cases, each its own process
  initial begin
    wait (turn == CASE_SHARE);
    case_start(CASE_SHARE);
    case_settings(8'd128, 7'd64, 8'd3, {8'd2, 8'd5, 8'd1}, 8'd0);
    share_cases();
    case_end(CASE_SHARE);
  end

  initial begin
    wait (turn == CASE_SATURATION);
    case_start(CASE_SATURATION);
    case_settings(8'd128, 7'd64, 8'd3, {8'd1, 8'd1, 8'd1}, 8'd8);
    share_saturation();
    case_end(CASE_SATURATION);
  end

  initial begin
    wait (turn == CASE_CLASS_PAIR);
    case_start(CASE_CLASS_PAIR);
    case_settings(8'd128, 7'd64, 8'd3, {8'd1, 8'd1, 8'd1}, 8'd8);
    share_class_pair();
    case_end(CASE_CLASS_PAIR);
  end

  initial begin
    wait (turn == CASE_LEAK2);
    case_start(CASE_LEAK2);
    case_settings(8'd128, 7'd64, 8'd3, {8'd1, 8'd1, 8'd1}, 8'd8);
    share_leak(2);
    case_end(CASE_LEAK2);
  end

  initial begin
    wait (turn == CASE_LEAK0);
    case_start(CASE_LEAK0);
    case_settings(8'd128, 7'd64, 8'd3, {8'd1, 8'd1, 8'd1}, 8'd8);
    share_leak(0);
    case_end(CASE_LEAK0);
  end

  // Run one starved case in its turn
  // The settings before the case take the share of the first argument.
  task automatic starved_case(input case_e id, input logic [7:0] prior_share,
                              input logic [7:0] share_value, input int unsigned starved,
                              input int unsigned lead = 0, input int unsigned launch_every = 0,
                              input int unsigned hold_return = 0);
    case_start(id);
    case_settings(8'd128, 7'd64, 8'd3, {8'd1, 8'd1, 8'd1}, prior_share);
    starved_source(share_value, starved, lead, launch_every, hold_return);
    case_end(id);
  endtask

  // Starved ports: one to four and eight at the reset values and with the
  // share off, four that launch now and then or return their credits, and
  // eight and fifteen that launch now and then
  initial begin
    wait (turn == CASE_STARVED8);
    starved_case(CASE_STARVED8, 8'd8, 8'd8, 1);
  end

  initial begin
    wait (turn == CASE_STARVED0);
    starved_case(CASE_STARVED0, 8'd8, 8'd0, 1);
  end

  initial begin
    wait (turn == CASE_STARVED_PAIR);
    starved_case(CASE_STARVED_PAIR, 8'd0, 8'd8, 2);
  end

  initial begin
    wait (turn == CASE_STARVED4_8);
    starved_case(CASE_STARVED4_8, 8'd8, 8'd8, 4);
  end

  initial begin
    wait (turn == CASE_STARVED4_0);
    starved_case(CASE_STARVED4_0, 8'd0, 8'd0, 4);
  end

  initial begin
    wait (turn == CASE_STARVED3_8);
    starved_case(CASE_STARVED3_8, 8'd8, 8'd8, 3);
  end

  initial begin
    wait (turn == CASE_STARVED3_0);
    starved_case(CASE_STARVED3_0, 8'd0, 8'd0, 3);
  end

  initial begin
    wait (turn == CASE_STARVED_LEAD);
    starved_case(CASE_STARVED_LEAD, 8'd8, 8'd8, 8, 400, 0, 0);
  end

  initial begin
    wait (turn == CASE_STARVED_LAUNCH8);
    starved_case(CASE_STARVED_LAUNCH8, 8'd8, 8'd8, 4, 0, 500, 4096);
  end

  initial begin
    wait (turn == CASE_STARVED_LAUNCH0);
    starved_case(CASE_STARVED_LAUNCH0, 8'd0, 8'd0, 4, 0, 500, 4096);
  end

  initial begin
    wait (turn == CASE_STARVED_RETURN8);
    starved_case(CASE_STARVED_RETURN8, 8'd8, 8'd8, 4, 0, 5000, 2048);
  end

  initial begin
    wait (turn == CASE_STARVED_RETURN0);
    starved_case(CASE_STARVED_RETURN0, 8'd0, 8'd0, 4, 0, 5000, 2048);
  end

  initial begin
    wait (turn == CASE_STARVED_MANY8_8);
    starved_case(CASE_STARVED_MANY8_8, 8'd8, 8'd8, 8, 0, 500, 4096);
  end

  initial begin
    wait (turn == CASE_STARVED_MANY8_0);
    starved_case(CASE_STARVED_MANY8_0, 8'd0, 8'd0, 8, 0, 500, 4096);
  end

  initial begin
    wait (turn == CASE_STARVED_MANY15_8);
    starved_case(CASE_STARVED_MANY15_8, 8'd8, 8'd8, 15, 0, 500, 4096);
  end

  initial begin
    wait (turn == CASE_STARVED_MANY15_0);
    starved_case(CASE_STARVED_MANY15_0, 8'd0, 8'd0, 15, 0, 500, 4096);
  end

  // Ports that stop launching after an overload of their own: two and
  // four, with the others starting 0 to 400 slots after the stop, at a
  // share of 8 and of 0
  task automatic flow_case(input case_e id, input logic [7:0] prior_share,
                           input logic [7:0] share_value, input int unsigned flows,
                           input int unsigned start, input int unsigned stray_first = 0,
                           input int unsigned stray_second = 0);
    case_start(id);
    case_settings(8'd128, 7'd64, 8'd3, {8'd1, 8'd1, 8'd1}, prior_share);
    starved_flow(share_value, flows, start, stray_first, stray_second);
    case_end(id);
  endtask

  initial begin
    wait (turn == CASE_FLOW2_AT0_8);
    flow_case(CASE_FLOW2_AT0_8, 8'd0, 8'd8, 2, 0);
  end

  initial begin
    wait (turn == CASE_FLOW2_AT50_8);
    flow_case(CASE_FLOW2_AT50_8, 8'd8, 8'd8, 2, 50);
  end

  initial begin
    wait (turn == CASE_FLOW2_AT100_8);
    flow_case(CASE_FLOW2_AT100_8, 8'd8, 8'd8, 2, 100);
  end

  initial begin
    wait (turn == CASE_FLOW2_AT200_8);
    flow_case(CASE_FLOW2_AT200_8, 8'd8, 8'd8, 2, 200);
  end

  initial begin
    wait (turn == CASE_FLOW2_AT400_8);
    flow_case(CASE_FLOW2_AT400_8, 8'd8, 8'd8, 2, 400);
  end

  initial begin
    wait (turn == CASE_FLOW4_AT0_8);
    flow_case(CASE_FLOW4_AT0_8, 8'd8, 8'd8, 4, 0);
  end

  initial begin
    wait (turn == CASE_FLOW4_AT50_8);
    flow_case(CASE_FLOW4_AT50_8, 8'd8, 8'd8, 4, 50);
  end

  initial begin
    wait (turn == CASE_FLOW4_AT100_8);
    flow_case(CASE_FLOW4_AT100_8, 8'd8, 8'd8, 4, 100);
  end

  initial begin
    wait (turn == CASE_FLOW4_AT200_8);
    flow_case(CASE_FLOW4_AT200_8, 8'd8, 8'd8, 4, 200);
  end

  initial begin
    wait (turn == CASE_FLOW4_AT400_8);
    flow_case(CASE_FLOW4_AT400_8, 8'd8, 8'd8, 4, 400);
  end

  initial begin
    wait (turn == CASE_FLOW2_AT0_0);
    flow_case(CASE_FLOW2_AT0_0, 8'd8, 8'd0, 2, 0);
  end

  initial begin
    wait (turn == CASE_FLOW2_AT50_0);
    flow_case(CASE_FLOW2_AT50_0, 8'd0, 8'd0, 2, 50);
  end

  initial begin
    wait (turn == CASE_FLOW2_AT100_0);
    flow_case(CASE_FLOW2_AT100_0, 8'd0, 8'd0, 2, 100);
  end

  initial begin
    wait (turn == CASE_FLOW2_AT200_0);
    flow_case(CASE_FLOW2_AT200_0, 8'd0, 8'd0, 2, 200);
  end

  initial begin
    wait (turn == CASE_FLOW2_AT400_0);
    flow_case(CASE_FLOW2_AT400_0, 8'd0, 8'd0, 2, 400);
  end

  initial begin
    wait (turn == CASE_FLOW4_AT0_0);
    flow_case(CASE_FLOW4_AT0_0, 8'd0, 8'd0, 4, 0);
  end

  initial begin
    wait (turn == CASE_FLOW4_AT50_0);
    flow_case(CASE_FLOW4_AT50_0, 8'd0, 8'd0, 4, 50);
  end

  initial begin
    wait (turn == CASE_FLOW4_AT100_0);
    flow_case(CASE_FLOW4_AT100_0, 8'd0, 8'd0, 4, 100);
  end

  initial begin
    wait (turn == CASE_FLOW4_AT200_0);
    flow_case(CASE_FLOW4_AT200_0, 8'd0, 8'd0, 4, 200);
  end

  initial begin
    wait (turn == CASE_FLOW4_AT400_0);
    flow_case(CASE_FLOW4_AT400_0, 8'd0, 8'd0, 4, 400);
  end

  // Two stopped ports that each launch one stray cell 20 and 36 slots
  // after the stop, which keeps their takes coming for a while longer
  initial begin
    wait (turn == CASE_STRAY2_AT100_8);
    flow_case(CASE_STRAY2_AT100_8, 8'd8, 8'd8, 2, 100, 20, 36);
  end

  initial begin
    wait (turn == CASE_STRAY2_AT400_8);
    flow_case(CASE_STRAY2_AT400_8, 8'd8, 8'd8, 2, 400, 20, 36);
  end

  initial begin
    wait (turn == CASE_STRAY2_AT100_0);
    flow_case(CASE_STRAY2_AT100_0, 8'd0, 8'd0, 2, 100, 20, 36);
  end

  initial begin
    wait (turn == CASE_STRAY2_AT400_0);
    flow_case(CASE_STRAY2_AT400_0, 8'd0, 8'd0, 2, 400, 20, 36);
  end

  // Idle credits parked everywhere
  initial begin
    wait (turn == CASE_IDLE_STALE);
    case_start(CASE_IDLE_STALE);
    case_settings(8'd128, 7'd64, 8'd3, {8'd1, 8'd1, 8'd1}, 8'd8);
    idle_stale();
    case_end(CASE_IDLE_STALE);
  end

  initial begin
    wait (turn == CASE_HELD_LEAK);
    case_start(CASE_HELD_LEAK);
    case_settings(8'd128, 7'd64, 8'd3, {8'd1, 8'd1, 8'd1}, 8'd8);
    held_leak();
    case_end(CASE_HELD_LEAK);
  end

  // Settings, then the cases of the part and the checks over them
  initial begin
    $display("tb_credit_sched: start");
    cfg = '0;
    cfg.fabric_en = 1'b1;
    share = 8'd0;
    cfg.credit_cap = 8'd128;
    cfg.idle_limit = 7'd64;
    cfg.resync_interval = 8'd4;
    cfg.credit_weight = {8'd1, 8'd1, 8'd1};
    cfg.port_en_in = '1;
    cfg.port_en_out = '1;
    {load_pct, req_err_pct, crd_drop_pct, ret_pct} = '0;
    {err_sent, err_seen, corr_sent, corr_seen, grants_seen, parks_seen} = '0;
    {words_checked, abs_checked, same_group_words} = '0;
    fault_kind = F_NONE;
    fault_all = 1'b0;
    traffic_on = 1'b0;
    {token_checks, token_empty_slots} = '0;
    foreach (eg_ready_pct[d]) eg_ready_pct[d] = 100;
    foreach (eg_drained[d]) eg_drained[d] = 0;
    foreach (out_issued[d]) out_issued[d] = 0;
    flow_cells = 0;
    stop_out = '0;
    policy_log_out = N;
    {held_quiet_seen, held_wait_seen, trickle_seen, crowded_seen} = '0;
    full_seen = 0;
    took_clear_seen = 0;

    // Run the cases of one part, or of all with +part=all
    if (!$value$plusargs("part=%s", part)) part = "all";
    $display("tb_credit_sched: part %s", part);
    pass_turn(-1);
    if (all_done) $fatal(1, "part %s has no cases", part);
    wait (all_done);
    $display("tb_credit_sched: %0d of %0d cases run", cases_run, CASE_COUNT);

    // Every grant and park was checked against the issue model
    $display("tb_credit_sched: issue model agreed in %0d output-cycles: %0d grants over the share, %0d decided by it, %0d class-0 grants over it beating weighted classes",
             tally(tally_checks), tally(tally_over), tally(tally_decided), tally(tally_class0));
    $display("tb_credit_sched: share counts fell %0d times by a take report and %0d times by returns, %0d cleared, %0d issued in a clear, %0d clamped",
             tally(tally_take), tally(tally_ret), tally(tally_clear), tally(tally_clear_issue),
             tally(tally_clamp));
    $display("tb_credit_sched: %0d slots taken from a class in turn, %0d grants to a class owed its turn, %0d picks past the share",
             tally(tally_swap), tally(tally_debt), tally(tally_fair));
    $display("tb_credit_sched: held back for quiet %0d, while crowded %0d and while full %0d source-slots, %0d requests passed over, %0d trickle grants",
             held_quiet_seen, crowded_seen, full_seen, held_wait_seen, trickle_seen);
    $display("tb_credit_sched: %0d credits to held-back sources for their takes", refill_seen);
    $display("tb_credit_sched: %0d times recent takes cleared at a source that is not active", took_clear_seen);

    // Print the cases reached, which dv/unit/credit_sched/reached.awk adds
    // up over the parts and requires above zero
    $display("tb_credit_sched: reached over %0d", tally(tally_over));
    $display("tb_credit_sched: reached decided %0d", tally(tally_decided));
    $display("tb_credit_sched: reached class0 %0d", tally(tally_class0));
    $display("tb_credit_sched: reached take %0d", tally(tally_take));
    $display("tb_credit_sched: reached return %0d", tally(tally_ret));
    $display("tb_credit_sched: reached clear %0d", tally(tally_clear));
    $display("tb_credit_sched: reached clear_issue %0d", tally(tally_clear_issue));
    $display("tb_credit_sched: reached clamp %0d", tally(tally_clamp));
    $display("tb_credit_sched: reached swap %0d", tally(tally_swap));
    $display("tb_credit_sched: reached debt %0d", tally(tally_debt));
    $display("tb_credit_sched: reached fair %0d", tally(tally_fair));
    $display("tb_credit_sched: reached held_quiet %0d", held_quiet_seen);
    $display("tb_credit_sched: reached held_wait %0d", held_wait_seen);
    $display("tb_credit_sched: reached trickle %0d", trickle_seen);
    $display("tb_credit_sched: reached held_crowded %0d", crowded_seen);
    $display("tb_credit_sched: reached held_full %0d", full_seen);
    $display("tb_credit_sched: reached refill %0d", refill_seen);
    $display("tb_credit_sched: reached took_cleared %0d", took_clear_seen);

    if (flow_misses != 0) $fatal(1, "%0d starved flow cases below the others' offer", flow_misses);

    if (arb_checks < 1000 || arb_wraps < 100) begin
      $fatal(1, "arbiter check: %0d cycles and %0d wraps, too few", arb_checks, arb_wraps);
    end
    $display("tb_credit_sched: arbiter agreed with the reference scan in %0d checks, %0d wraps", arb_checks,
             arb_wraps);

    wait (lane_store_done == '1);
    $display("tb_credit_sched: lane store cases done at k = 2, 4 and 8");

    $display("PASS tb_credit_sched: %0d grants, %0d parks, %0d words and %0d absolute words checked",
             grants_seen, parks_seen, words_checked, abs_checked);
    $finish;
  end

endmodule
