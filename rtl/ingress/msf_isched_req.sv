// Scheduler request word sender

module msf_isched_req
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG        = CFG_64,
    parameter  type         req_word_t = msf_pkg::req_word_t,
    localparam int unsigned P          = CFG.n * CFG.k,
    localparam int unsigned NV         = P * NUM_CLS,
    localparam int unsigned VI_W       = $clog2(NV),
    localparam int unsigned K_W        = CFG.k > 1 ? $clog2(CFG.k) : 1
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic      [PORT_W-1:0]                         port_idx_i,
    input  tb_t                                            tb_i,
    input  logic                                           init_i,
    input  logic      [    VI_W:0]                         init_idx_i,
    input  logic      [       7:0]                         resync_interval_i,
    // Counters of the OM met two slots later, as folded in phase 0 and
    // registered for phase 1
    output logic      [   K_W-1:0]                         snap_om_o,
    input  logic      [ CFG.n-1:0][NUM_CLS-1:0][CTR_W-1:0] snap_req_i,
    input  logic      [ CFG.n-1:0][NUM_CLS-1:0][CTR_W-1:0] snap_ret_i,
    input  logic      [ CFG.n-1:0][  CTR_W-1:0]            snap_iuse_i,
    input  logic      [ CFG.n-1:0][  CTR_W-1:0]            snap_iret_i,
    output req_word_t                                      req_o
);

  localparam int unsigned N = CFG.n;
  localparam int unsigned K = CFG.k;
  localparam int unsigned N_SH = $clog2(CFG.n);
  localparam int unsigned NG = 2 * NUM_CLS + 2;  // groups per OM
  localparam int unsigned G_IUSE = 2 * NUM_CLS;
  localparam int unsigned G_IRET = 2 * NUM_CLS + 1;
  localparam int unsigned NRO = NUM_CLS + 1;  // returned classes and idle returned
  localparam int unsigned HALVES = N > ABS_VALS ? 2 : 1;
  localparam int unsigned NROT = NG * HALVES;  // absolute rotation entries
  localparam int unsigned ROT_W = $clog2(NROT);
  localparam int unsigned FIELDS = 4;
  localparam int unsigned USE_W = 3;
  localparam int unsigned DMAX = (1 << DELTA_W) - 1;
  localparam int unsigned ROW_W = NG * N * CTR_W;
  localparam int unsigned SNAP_LEAD = 2;  // slots from the snapshot to the meeting
  // A pending change above FIELDS fields of DMAX is only ever sent in part,
  // so the pipeline carries it saturated
  localparam int unsigned PEND_W = $clog2(FIELDS * DMAX + 1) + 1;
  localparam int unsigned PEND_MAX = (1 << PEND_W) - 1;

  typedef logic [CTR_W-1:0] ctr_t;
  typedef ctr_t [NG-1:0][N-1:0] row_t;
  typedef logic [PEND_W-1:0] pend_t;
  typedef pend_t [NG-1:0][N-1:0] pend_row_t;
  typedef logic [FIELDS-1:0] level_t;  // pending change above 0, 15, 30 and 45
  typedef logic [USE_W-1:0] use_t;
  typedef logic [DELTA_W-1:0] delta_t;
  typedef ctr_t [ABS_VALS-1:0] abs_vals_row_t;

  logic [K_W-1:0] im_idx;
  logic           ph;

  assign im_idx = K_W'(port_idx_i >> N_SH);
  assign ph     = tb_i.ph;

  // Gather the snapshot by group
  row_t snap;

  for (genvar d = 0; d < N; d++) begin : g_snap
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
      assign snap[c][d]         = snap_req_i[d][c];
      assign snap[NUM_CLS+c][d] = snap_ret_i[d][c];
    end
    assign snap[G_IUSE][d] = snap_iuse_i[d];
    assign snap[G_IRET][d] = snap_iret_i[d];
  end

  // Values last sent, one row per OM
  logic           sent_re;
  logic [K_W-1:0] sent_raddr;
  row_t           sent_rdata;
  logic           sent_we;
  logic [K_W-1:0] sent_waddr;
  row_t           sent_wdata;

  msf_ram_1r1w #(
      .WIDTH     (ROW_W),
      .DEPTH     (K),
      .WDATA_FALL(1'b0),
      .WADDR_FALL(1'b1),
      .WEN_FALL  (1'b0)
  ) u_sent_ram (
      .clk_i  (clk_i),
      .re_i   (sent_re),
      .raddr_i(sent_raddr),
      .rdata_o(sent_rdata),
      .we_i   (sent_we),
      .waddr_i(sent_waddr),
      .wdata_i(sent_wdata)
  );

  // Read the row for the snapshot in phase 0, and again for the store in
  // phase 1 of the slot before the meeting
  assign sent_re = 1'b1;
  assign sent_raddr = ph ? K_W'(tb_i.slot) + im_idx + 1'b1
                         : K_W'(tb_i.slot) + im_idx + K_W'(SNAP_LEAD);

  // Round-robin pointers and absolute rotation of every OM
  logic          [ CLS_W-1:0] req_ptr_q   [K];
  logic          [       2:0] ret_ptr_q   [K];
  logic          [ ROT_W-1:0] rot_ptr_q   [K];

  // Snapshot in phase 0, two slots before the meeting, taken in phase 1
  logic          [   K_W-1:0] meet_om, snap_om_q;
  logic                       frame_start;
  logic          [       7:0] frame_cnt_q;
  logic                       abs_frame_q;
  logic                       meet_abs;
  row_t                       sent_base;
  pend_row_t                  pend;
  level_t        [    NG-1:0] level;
  logic          [ ROT_W-1:0] rot;
  logic          [RGRP_W-1:0] rot_grp;
  logic                       rot_half;
  abs_vals_row_t              abs_vals;

  assign meet_om     = K_W'(tb_i.slot) + im_idx + K_W'(SNAP_LEAD);
  assign snap_om_o   = snap_om_q;
  assign frame_start = (K_W'(tb_i.slot) + K_W'(SNAP_LEAD)) == '0;
  assign meet_abs    = frame_start ? frame_cnt_q == '0 : abs_frame_q;

  // At k = 2 the previous meeting with the OM stores its row in the cycle
  // of the snapshot read, which returns the old row, so the store is
  // forwarded
  if (K <= 2) begin : g_sent_fwd
    logic fwd_q;
    row_t fwd_row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fwd_q     <= 1'b0;
        fwd_row_q <= '0;
      end else if (!ph) begin
        fwd_q     <= sent_we && sent_waddr == sent_raddr;
        fwd_row_q <= sent_wdata;
      end
    end

    assign sent_base = fwd_q ? fwd_row_q : sent_rdata;
  end else begin : g_sent_ram
    assign sent_base = sent_rdata;
  end

  // Keep the phase 0 state of the snapshot for phase 1
  logic snap_vld_q;
  logic snap_abs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_vld_q <= 1'b0;
      snap_abs_q <= 1'b0;
    end else if (!ph) begin
      snap_vld_q <= !init_i;
      snap_abs_q <= meet_abs;
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NG; g++) begin
      level[g] = '0;
      for (int unsigned d = 0; d < N; d++) begin
        ctr_t diff;
        diff = snap[g][d] - sent_base[g][d];
        pend[g][d] = (diff > ctr_t'(PEND_MAX)) ? pend_t'(PEND_MAX) : pend_t'(diff);
        for (int unsigned u = 0; u < FIELDS; u++) begin
          if (pend[g][d] > pend_t'(u * DMAX)) level[g][u] = 1'b1;
        end
      end
    end
  end

  // Keep the four counters of the absolute field whole
  assign rot      = rot_ptr_q[meet_om];
  assign rot_grp  = RGRP_W'(32'(rot) / HALVES + 1);
  assign rot_half = HALVES > 1 ? rot[0] : 1'b0;

  always_comb begin
    abs_vals = '0;
    for (int unsigned v = 0; v < ABS_VALS; v++) begin
      int unsigned d;
      d = 32'(rot_half) * ABS_VALS + v;
      if (d < N) abs_vals[v] = snap[32'(rot_grp)-1][d];
    end
  end

  // Count frames for the absolute words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_cnt_q <= '0;
      abs_frame_q <= 1'b0;
    end else if (!ph && !init_i && frame_start) begin
      abs_frame_q <= frame_cnt_q == '0;
      frame_cnt_q <= (frame_cnt_q == '0) ? resync_interval_i - (resync_interval_i != '0)
                                         : frame_cnt_q - 1'b1;
    end
  end

  // Register the snapshot stage in phase 1, and move it on a slot later for
  // word 1 and the store
  logic                       a_vld_q;
  logic                       a_abs_q;
  logic          [   K_W-1:0] a_om_q;
  pend_row_t                  a_pend_q;
  level_t        [    NG-1:0] a_level_q;
  logic          [RGRP_W-1:0] a_abs_grp_q;
  logic                       a_abs_half_q;
  abs_vals_row_t              a_abs_vals_q;
  logic          [   K_W-1:0] l_om_q;
  pend_row_t                  l_pend_q;
  logic                       l_abs_q;
  logic          [RGRP_W-1:0] l_abs_grp_q;
  logic                       l_abs_half_q;
  abs_vals_row_t              l_abs_vals_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_vld_q      <= 1'b0;
      a_abs_q      <= 1'b0;
      a_om_q       <= '0;
      a_pend_q     <= '0;
      a_level_q    <= '0;
      a_abs_grp_q  <= '0;
      a_abs_half_q <= 1'b0;
      a_abs_vals_q <= '0;
      l_om_q       <= '0;
      l_pend_q     <= '0;
      l_abs_q      <= 1'b0;
      l_abs_grp_q  <= '0;
      l_abs_half_q <= 1'b0;
      l_abs_vals_q <= '0;
    end else if (ph) begin
      a_vld_q      <= snap_vld_q;
      a_abs_q      <= snap_abs_q;
      a_om_q       <= meet_om;
      a_pend_q     <= pend;
      a_level_q    <= level;
      a_abs_grp_q  <= rot_grp;
      a_abs_half_q <= rot_half;
      a_abs_vals_q <= abs_vals;
      l_om_q       <= a_om_q;
      l_pend_q     <= a_pend_q;
      l_abs_q      <= a_abs_q;
      l_abs_grp_q  <= a_abs_grp_q;
      l_abs_half_q <= a_abs_half_q;
      l_abs_vals_q <= a_abs_vals_q;
    end
  end

  // Pick the group of one field. A group has a field left while its
  // pending change is above the fields it already has.
  typedef struct packed {
    logic [RGRP_W-1:0] grp;
    logic [1:0]        use_idx;
    logic              iuse_ret;
  } pick_t;

  function automatic pick_t pick_field(input level_t [NG-1:0] lvl, input use_t [NG-1:0] used,
                                       input logic [CLS_W-1:0] rp, input logic [2:0] op,
                                       input logic late, output logic [CLS_W-1:0] rp_next,
                                       output logic [2:0] op_next, output int g);
    logic        [   NG-1:0] left;
    logic                    found_req;
    logic                    found_ret;
    int unsigned             g_req;
    int unsigned             g_ret;
    logic        [CLS_W-1:0] rp_found;
    logic        [      2:0] op_found;
    pick_t                   res;
    for (int unsigned gg = 0; gg < NG; gg++) begin
      left[gg] = (32'(used[gg]) < FIELDS) && lvl[gg][used[gg][1:0]];
    end
    found_req = 1'b0;
    found_ret = 1'b0;
    g_req     = 0;
    g_ret     = 0;
    rp_found  = rp;
    op_found  = op;
    for (int unsigned t = 0; t < NUM_CLS; t++) begin
      int unsigned c;
      c = (32'(rp) + t) % NUM_CLS;
      if (!found_req && left[c]) begin
        found_req = 1'b1;
        g_req     = c;
        rp_found  = CLS_W'(c + 1);
      end
    end
    for (int unsigned t = 0; t < NRO; t++) begin
      int unsigned e;
      e = (32'(op) + t) % NRO;
      if (!found_ret && left[(e<NUM_CLS)?NUM_CLS+e : G_IRET]) begin
        found_ret = 1'b1;
        g_ret     = (e < NUM_CLS) ? NUM_CLS + e : G_IRET;
        op_found  = 3'((e + 1) % NRO);
      end
    end
    rp_next = rp;
    op_next = op;
    g       = -1;
    if (left[G_IUSE]) begin
      g = G_IUSE;
    end else if (!late && found_req) begin
      g       = int'(g_req);
      rp_next = rp_found;
    end else if (found_ret) begin
      g       = int'(g_ret);
      op_next = op_found;
    end else if (found_req) begin
      g       = int'(g_req);
      rp_next = rp_found;
    end
    res = '0;
    if (g >= 0) begin
      res.grp      = RGRP_W'(g + 1);
      res.use_idx  = used[g][1:0];
      res.iuse_ret = g != G_IUSE && 32'(g) >= NUM_CLS && left[G_IUSE];
    end
    return res;
  endfunction

  // Pick fields 0 and 1 in phase 0 of the slot before the meeting
  pick_t [1:0] early_pick;
  use_t [NG-1:0] early_used;
  logic [CLS_W-1:0] early_rp;
  logic [2:0] early_op;

  always_comb begin
    logic [CLS_W-1:0] rp;
    logic [      2:0] op;
    int               g;
    g          = -1;
    rp         = req_ptr_q[a_om_q];
    op         = ret_ptr_q[a_om_q];
    early_used = '0;
    for (int unsigned f = 0; f < 2; f++) begin
      early_pick[f] = pick_field(a_level_q, early_used, rp, op, 1'b0, rp, op, g);
      if (g >= 0) early_used[g] = early_used[g] + 1'b1;
    end
    early_rp = rp;
    early_op = op;
  end

  logic              b_vld_q;
  logic              b_abs_q;
  logic  [  K_W-1:0] b_om_q;
  pick_t [      1:0] b_pick_q;
  use_t  [   NG-1:0] b_used_q;
  logic  [CLS_W-1:0] b_rp_q;
  logic  [      2:0] b_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_vld_q  <= 1'b0;
      b_abs_q  <= 1'b0;
      b_om_q   <= '0;
      b_pick_q <= '0;
      b_used_q <= '0;
      b_rp_q   <= '0;
      b_op_q   <= '0;
    end else if (!ph) begin
      b_vld_q  <= a_vld_q && !init_i;
      b_abs_q  <= a_abs_q;
      b_om_q   <= a_om_q;
      b_pick_q <= early_pick;
      b_used_q <= early_used;
      b_rp_q   <= early_rp;
      b_op_q   <= early_op;
    end
  end

  // Pick fields 2 and 3 in phase 1 of the slot before the meeting, none
  // beside an absolute field
  pick_t [1:0] late_pick;
  use_t [NG-1:0] late_used;
  logic [CLS_W-1:0] late_rp;
  logic [2:0] late_op;

  always_comb begin
    logic [CLS_W-1:0] rp;
    logic [      2:0] op;
    int               g;
    g         = -1;
    rp        = b_rp_q;
    op        = b_op_q;
    late_used = b_used_q;
    late_pick = '0;
    if (!b_abs_q) begin
      for (int unsigned f = 0; f < 2; f++) begin
        late_pick[f] = pick_field(a_level_q, late_used, rp, op, f == 1, rp, op, g);
        if (g >= 0) late_used[g] = late_used[g] + 1'b1;
      end
    end
    late_rp = rp;
    late_op = op;
  end

  logic               c_vld_q;
  pick_t [FIELDS-1:0] c_pick_q;
  use_t  [    NG-1:0] c_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_vld_q  <= 1'b0;
      c_pick_q <= '0;
      c_used_q <= '0;
    end else if (ph) begin
      c_vld_q  <= b_vld_q && !init_i;
      c_pick_q <= {late_pick, b_pick_q};
      c_used_q <= late_used;
    end
  end

  // Move the pointers past the groups sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned j = 0; j < K; j++) begin
        req_ptr_q[j] <= '0;
        ret_ptr_q[j] <= '0;
        rot_ptr_q[j] <= '0;
      end
    end else if (ph && b_vld_q && !init_i) begin
      req_ptr_q[b_om_q] <= late_rp;
      ret_ptr_q[b_om_q] <= late_op;
      if (b_abs_q) begin
        rot_ptr_q[b_om_q] <= (32'(rot_ptr_q[b_om_q]) == NROT - 1) ? '0 : rot_ptr_q[b_om_q] + 1'b1;
      end
    end
  end

  // Build the field contents
  function automatic delta_t clamp_delta(input pend_t pend_value, input logic [1:0] use_count);
    pend_t base;
    base = pend_t'(32'(use_count) * DMAX);
    if (pend_value <= base) return '0;
    if (pend_value - base >= pend_t'(DMAX)) return delta_t'(DMAX);
    return delta_t'(pend_value - base);
  endfunction

  function automatic req_inc_t build_field(input logic [RGRP_W-1:0] grp, input logic [1:0] use_idx,
                                           input pend_row_t pend_row);
    req_inc_t fld;
    fld     = '0;
    fld.grp = grp;
    if (grp != RGRP_NONE) begin
      for (int unsigned d = 0; d < N; d++) begin
        fld.delta[d] = clamp_delta(pend_row[32'(grp)-1][d], use_idx);
      end
    end
    return fld;
  endfunction

  // Form word 0 in phase 1 before the meeting from the early picks, and
  // word 1 in its phase 0
  req_wbody_t  body0;
  req_wbody_t  body1;
  req_inc_pl_t inc0;
  req_inc_pl_t inc1;
  req_abs_pl_t abs1;

  always_comb begin
    inc0          = '0;
    inc0.a        = build_field(b_pick_q[0].grp, b_pick_q[0].use_idx, a_pend_q);
    inc0.b        = build_field(b_pick_q[1].grp, b_pick_q[1].use_idx, a_pend_q);
    inc1          = '0;
    inc1.a        = build_field(c_pick_q[2].grp, c_pick_q[2].use_idx, l_pend_q);
    inc1.b        = build_field(c_pick_q[3].grp, c_pick_q[3].use_idx, l_pend_q);
    abs1          = '0;
    abs1.f.grp    = l_abs_grp_q;
    abs1.f.half   = l_abs_half_q;
    abs1.f.val    = l_abs_vals_q;
    body0         = '0;
    body0.src     = port_idx_i;
    body0.state   = PST_RUN;
    body0.payload = inc0;
    body1         = body0;
    body1.abs     = l_abs_q;
    body1.payload = l_abs_q ? REQ_PAYLOAD_W'(abs1) : REQ_PAYLOAD_W'(inc1);
  end

  logic [PLANE_WORD_W-1:0] cw0;
  logic [PLANE_WORD_W-1:0] cw1;

  msf_secded_enc #(
      .DATA_W(PLANE_BODY_W)
  ) u_enc0 (
      .data_i(body0),
      .cw_o  (cw0)
  );

  msf_secded_enc #(
      .DATA_W(PLANE_BODY_W)
  ) u_enc1 (
      .data_i(body1),
      .cw_o  (cw1)
  );

  // Encode the idle word, which names the port and carries no field
  req_wbody_t                    body_idle;
  logic       [PLANE_WORD_W-1:0] cw_idle;

  always_comb begin
    body_idle       = '0;
    body_idle.state = PST_RUN;
    body_idle.src   = port_idx_i;
  end

  msf_secded_enc #(
      .DATA_W(PLANE_BODY_W)
  ) u_enc_idle (
      .data_i(body_idle),
      .cw_o  (cw_idle)
  );

  // Drive word 0 in phase 0 and word 1 in phase 1 of the meeting
  // Outside meetings, during table initialization, the lane carries the idle
  // word, so that a lane stuck at zero always shows as a code error.
  req_word_t req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (ph) begin
      if (b_vld_q && !init_i) begin
        req_q <= {cw0[PLANE_WORD_W-1:PLANE_CHK_W], ~cw0[PLANE_CHK_W-1:0]};
      end else begin
        req_q <= {cw_idle[PLANE_WORD_W-1:PLANE_CHK_W], ~cw_idle[PLANE_CHK_W-1:0]};
      end
    end else begin
      if (c_vld_q) begin
        req_q <= {cw1[PLANE_WORD_W-1:PLANE_CHK_W], ~cw1[PLANE_CHK_W-1:0]};
      end else begin
        req_q <= {cw_idle[PLANE_WORD_W-1:PLANE_CHK_W], ~cw_idle[PLANE_CHK_W-1:0]};
      end
    end
  end

  assign req_o = req_q;

  // Store the values sent in phase 0 of the meeting, on the row read again
  // in the cycle before it
  row_t sent_next;

  always_comb begin
    for (int unsigned g = 0; g < NG; g++) begin
      for (int unsigned d = 0; d < N; d++) begin
        pend_t limit;
        pend_t take;
        logic  whole;
        limit = pend_t'(32'(c_used_q[g]) * DMAX);
        whole = l_abs_q && 32'(l_abs_grp_q) == g + 1 && d / ABS_VALS == 32'(l_abs_half_q);
        take = (l_pend_q[g][d] <= limit) ? l_pend_q[g][d] : limit;
        sent_next[g][d] = whole ? l_abs_vals_q[d%ABS_VALS] : sent_rdata[g][d] + ctr_t'(take);
      end
    end
  end

  always_comb begin
    sent_we    = 1'b0;
    sent_waddr = l_om_q;
    sent_wdata = sent_next;
    if (init_i) begin
      sent_we    = 32'(init_idx_i) < K;
      sent_waddr = K_W'(init_idx_i);
      sent_wdata = '0;
    end else if (!ph) begin
      sent_we = c_vld_q;
    end
  end

  // Register the snapshot OM from the time base of the next cycle
  // The flop has no reset. The time base is held at slot 0 in reset, so the
  // flop holds the value of the first cycle when reset is released.
  always_ff @(posedge clk_i) begin
    snap_om_q <= K_W'(tb_i.slot) + K_W'(tb_i.ph) + im_idx + K_W'(SNAP_LEAD);
  end

`ifndef SYNTHESIS
  a_snap_om :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_om_q == meet_om)
  else $error("msf_isched_req: registered snapshot OM out of step");

  // Sum the deltas of each counter over the fields of the meeting
  logic delta_over;
  logic iuse_ret_bad;

  always_comb begin
    delta_over = 1'b0;
    for (int unsigned g = 0; g < NG; g++) begin
      for (int unsigned d = 0; d < N; d++) begin
        int unsigned total;
        total = 0;
        for (int unsigned f = 0; f < FIELDS; f++) begin
          if (32'(c_pick_q[f].grp) == g + 1) begin
            total += 32'(clamp_delta(l_pend_q[g][d], c_pick_q[f].use_idx));
          end
        end
        if (total > 32'(l_pend_q[g][d])) delta_over = 1'b1;
      end
    end
    iuse_ret_bad = 1'b0;
    for (int unsigned f = 0; f < FIELDS; f++) begin
      if (c_pick_q[f].iuse_ret) iuse_ret_bad = 1'b1;
    end
  end

  a_iuse_before_ret :
  assert property (@(posedge clk_i) disable iff (!rst_ni) c_vld_q && !ph |-> !iuse_ret_bad)
  else $error("msf_isched_req: returned group sent while idle used is pending");

  a_delta_within_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) c_vld_q && !ph |-> !delta_over)
  else $error("msf_isched_req: field deltas above the pending change");

  a_reread_same_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ph && b_vld_q && !init_i |-> sent_raddr == a_om_q)
  else $error("msf_isched_req: values last sent read again from another row");

  a_idle_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(rst_ni) && $past(init_i) |->
      req_q == {cw_idle[PLANE_WORD_W-1:PLANE_CHK_W], ~cw_idle[PLANE_CHK_W-1:0]})
  else $error("msf_isched_req: word other than idle sent during table initialization");
`endif

endmodule
