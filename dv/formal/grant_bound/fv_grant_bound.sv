// Allocator wait bound proof wrapper

module fv_grant_bound
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_PROOF,
    localparam int unsigned K      = CFG.k,
    localparam int unsigned M      = CFG.m,
    localparam int unsigned N      = CFG.n,
    localparam int unsigned P      = CFG.n * CFG.k,
    localparam int unsigned PORT_B = $clog2(P),
    localparam int unsigned J_B    = $clog2(CFG.k),
    localparam int unsigned CNT_B  = K * NUM_CLS * 4,
    localparam int unsigned FREE_W = P * CNT_B + 24 + PORT_B + J_B + CLS_W + CFG.slot_w
) (
    input logic              clk_i,
    input logic [FREE_W-1:0] free_i
);

  // Wait bound of the slot allocator specification, in counted decisions
  localparam int unsigned AGED_WAIT = 48;
  localparam int unsigned AGE_TICK = 16;
  localparam int unsigned WEIGHTED = (NUM_CLS - 1) * K;
  localparam int unsigned STRICT_BOUND = AGED_WAIT + K - 1;
  localparam int unsigned WEIGHTED_BOUND = AGED_WAIT + WEIGHTED - 1;
  localparam int unsigned WAIT_W = $clog2(WEIGHTED_BOUND + 2);
  localparam int unsigned W_B = $clog2(WEIGHTED);
  localparam int unsigned SUB_B = $clog2(N);
  localparam int unsigned KM = K * M;
  localparam int unsigned U_W = $clog2(KM);
  localparam int unsigned OCC_W = $clog2(CFG.vomq_depth + 1);

  typedef logic [SLOT_W_MAX-1:0] slot_t;
  typedef lcnt_t [K-1:0][NUM_CLS-1:0] report_t;
  typedef logic [KM-1:0][K-1:0][N-1:0][MOD_W-1:0] row_tab_t;
  typedef logic [KM-1:0][K-1:0][MOD_W-1:0] col_tab_t;

  // Central point of every port per schedule phase
  function automatic row_tab_t row_table();
    row_tab_t tab;
    for (int unsigned u = 0; u < KM; u++) begin
      for (int unsigned i = 0; i < K; i++) begin
        for (int unsigned s = 0; s < N; s++) tab[u][i][s] = MOD_W'(im_to_cim(i, s, u, K, M));
      end
    end
    return tab;
  endfunction

  function automatic col_tab_t col_table();
    col_tab_t tab;
    for (int unsigned u = 0; u < KM; u++) begin
      for (int unsigned i = 0; i < K; i++) tab[u][i] = MOD_W'(cim_to_out(i, u, K));
    end
    return tab;
  endfunction

  localparam row_tab_t ROW_TAB = row_table();
  localparam col_tab_t COL_TAB = col_table();

  // Split the free inputs
  cnt_rpt_t [P-1:0] cnt;
  logic [2:0][7:0] weight;
  logic [PORT_B-1:0] watch_port_in;
  logic [J_B-1:0] watch_om_in;
  logic [CLS_W-1:0] watch_cls_in;
  logic [CFG.slot_w-1:0] start_in;

  always_comb begin
    cnt = '0;
    for (int x = 0; x < P; x++) begin
      for (int j = 0; j < K; j++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          cnt[x][j][c].cells = free_i[(x*K+j)*NUM_CLS*4+c*4+2+:2];
          cnt[x][j][c].flows = free_i[(x*K+j)*NUM_CLS*4+c*4+:2];
        end
      end
    end
    weight        = free_i[P*CNT_B+:24];
    watch_port_in = free_i[P*CNT_B+24+:PORT_B];
    watch_om_in   = free_i[P*CNT_B+24+PORT_B+:J_B];
    watch_cls_in  = free_i[P*CNT_B+24+PORT_B+J_B+:CLS_W];
    start_in      = free_i[P*CNT_B+24+PORT_B+J_B+CLS_W+:CFG.slot_w];
  end

  // Reset for the first cycles, then a free-running time base from any slot,
  // so that the first decisions fall anywhere between two age ticks
  logic  rst_n;
  slot_t slot_q;
  logic  ph_q;
  tb_t   tb;

  fv_timebase u_timebase (
      .clk_i  (clk_i),
      .start_i(slot_t'(start_in)),
      .rst_no (rst_n),
      .tb_o   (tb)
  );

  assign slot_q = tb.slot;
  assign ph_q   = tb.ph;

  // Hold the class weights from reset on, as the registers do in operation
  logic [2:0][7:0] weight_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) weight_q <= weight;
  end

  grant_t [P-1:0] grant;
  logic [M-1:0][K-1:0][K-1:0][5:0] occ;
  logic [SLOT_W_MAX-1:0] occ_slot;

  msf_slot_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .tb_i      (tb),
      .weight_i  (weight_q),
      .cnt_i     (cnt),
      .grant_o   (grant),
      .occ_o     (occ),
      .occ_slot_o(occ_slot)
  );

  // Pick the watched (port, OM, class) freely at reset
  logic [PORT_B-1:0] watch_port_q;
  logic [J_B-1:0] watch_om_q;
  logic [CLS_W-1:0] watch_cls_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      watch_port_q <= watch_port_in;
      watch_om_q   <= watch_om_in;
      watch_cls_q  <= watch_cls_in;
    end
  end

  // Keep the port's reports and grants of the last two slots. In real slot
  // R the grant bus and occ_o hold logical slot T = R + GRANT_LEAD, decided
  // from the report of real slot R - 2 and after the grants of T - 1, T - 2.
  report_t report_q[2];
  grant_t seen_q[2];
  logic started_q;
  grant_t now;
  slot_t logical;

  assign now = grant[watch_port_q];
  assign logical = slot_q + slot_t'(GRANT_LEAD);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      report_q[0] <= '0;
      report_q[1] <= '0;
      seen_q[0] <= '0;
      seen_q[1] <= '0;
      started_q <= 1'b0;
    end else if (ph_q) begin
      report_q[1] <= report_q[0];
      seen_q[1] <= seen_q[0];
      started_q <= 1'b1;
      for (int j = 0; j < K; j++) report_q[0][j] <= cnt[watch_port_q][j];
      seen_q[0] <= now;
    end
  end

  // Rebuild ready, granted and room of every pair of the port
  logic [NUM_CLS-1:0][K-1:0] ready;
  logic [NUM_CLS-1:0][K-1:0] granted;
  logic [K-1:0] room;
  logic [MOD_W-1:0] row;
  logic [MOD_W-1:0] col;

  always_comb begin
    row = ROW_TAB[logical[U_W-1:0]][watch_port_q>>SUB_B][watch_port_q[SUB_B-1:0]];
    col = COL_TAB[logical[U_W-1:0]][watch_port_q>>SUB_B];
    for (int j = 0; j < K; j++) begin
      logic [OCC_W:0] queued;
      queued  = (OCC_W + 1)'(occ[row][col][j]) - (OCC_W + 1)'(now.vld && now.om == MOD_W'(j));
      room[j] = queued < (OCC_W + 1)'(CFG.vomq_depth);
    end
    for (int c = 0; c < NUM_CLS; c++) begin
      for (int j = 0; j < K; j++) begin
        int unsigned cells_used;
        int unsigned flows_used;
        cells_used = 0;
        flows_used = 0;
        for (int d = 0; d < 2; d++) begin
          if (seen_q[d].vld && seen_q[d].om == MOD_W'(j) && seen_q[d].cls == CLS_W'(c)) begin
            cells_used++;
            if (seen_q[d].q != '0) flows_used++;
          end
        end
        ready[c][j] = int'(report_q[1][j][c].cells) > cells_used &&
            int'(report_q[1][j][c].flows) > flows_used;
        granted[c][j] = now.vld && now.om == MOD_W'(j) && now.cls == CLS_W'(c);
      end
    end
  end

  // Model the ages and the designated pair of each group
  logic [NUM_CLS-1:0][K-1:0][1:0] age_q;
  logic [NUM_CLS-1:0][K-1:0][1:0] age_d;
  logic strict_on_q;
  logic [J_B-1:0] strict_at_q;
  logic [J_B-1:0] strict_ptr_q;
  logic weighted_on_q;
  logic [W_B-1:0] weighted_at_q;
  logic [W_B-1:0] weighted_ptr_q;
  logic [K-1:0] strict_aged;
  logic [WEIGHTED-1:0] weighted_aged;
  logic [WEIGHTED-1:0] weighted_ready;
  logic [WEIGHTED-1:0] weighted_room;
  logic tick;

  assign tick = logical[$clog2(AGE_TICK)-1:0] == '0;

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      for (int j = 0; j < K; j++) begin
        age_d[c][j] = age_q[c][j];
        if (!ready[c][j] || granted[c][j]) age_d[c][j] = 2'd0;
        else if (tick && age_q[c][j] != 2'd3) age_d[c][j] = age_q[c][j] + 2'd1;
      end
    end
    for (int j = 0; j < K; j++) strict_aged[j] = age_d[0][j] == 2'd3;
    for (int c = 1; c < NUM_CLS; c++) begin
      for (int j = 0; j < K; j++) begin
        weighted_aged[(c-1)*K+j]  = age_d[c][j] == 2'd3;
        weighted_ready[(c-1)*K+j] = ready[c][j];
        weighted_room[(c-1)*K+j]  = room[j];
      end
    end
  end

  // Find the next aged pair of a group at or after its pointer
  logic strict_found;
  logic [J_B-1:0] strict_next;
  logic weighted_found;
  logic [W_B-1:0] weighted_next;

  always_comb begin
    strict_found = 1'b0;
    strict_next = '0;
    for (int d = K - 1; d >= 0; d--) begin
      logic [J_B-1:0] at;
      at = strict_ptr_q + J_B'(d);
      if (strict_aged[at]) begin
        strict_found = 1'b1;
        strict_next  = at;
      end
    end
    weighted_found = 1'b0;
    weighted_next  = '0;
    for (int d = WEIGHTED - 1; d >= 0; d--) begin
      int unsigned at;
      at = int'(weighted_ptr_q) + d;
      if (at >= WEIGHTED) at = at - WEIGHTED;
      if (weighted_aged[at]) begin
        weighted_found = 1'b1;
        weighted_next  = W_B'(at);
      end
    end
  end

  // Move a designation only when its pair is no longer aged
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      age_q <= '0;
      strict_on_q <= 1'b0;
      strict_at_q <= '0;
      strict_ptr_q <= '0;
      weighted_on_q <= 1'b0;
      weighted_at_q <= '0;
      weighted_ptr_q <= '0;
    end else if (ph_q) begin
      age_q <= age_d;
      if (!(strict_on_q && strict_aged[strict_at_q])) begin
        strict_on_q <= strict_found;
        if (strict_found) begin
          strict_at_q  <= strict_next;
          strict_ptr_q <= strict_next + 1'b1;
        end
      end
      if (!(weighted_on_q && weighted_aged[weighted_at_q])) begin
        weighted_on_q <= weighted_found;
        if (weighted_found) begin
          weighted_at_q  <= weighted_next;
          weighted_ptr_q <= (int'(weighted_next) == WEIGHTED - 1) ? '0 : weighted_next + 1'b1;
        end
      end
    end
  end

  // Leave out the decisions that the bound does not count
  logic strict_skip;
  logic weighted_skip;
  logic watch_ready;
  logic watch_granted;
  logic counted;
  logic [WAIT_W-1:0] bound;
  logic [WAIT_W-1:0] wait_q;

  assign strict_skip = strict_on_q && ready[0][strict_at_q] && !room[strict_at_q];
  assign weighted_skip = (weighted_on_q && weighted_ready[weighted_at_q] &&
                          !weighted_room[weighted_at_q]) || (now.vld && now.cls == '0);
  assign watch_ready = ready[watch_cls_q][watch_om_q];
  assign watch_granted = granted[watch_cls_q][watch_om_q];
  assign counted = watch_ready && !watch_granted &&
      !((watch_cls_q == '0) ? strict_skip : weighted_skip);
  assign bound = (watch_cls_q == '0) ? WAIT_W'(STRICT_BOUND) : WAIT_W'(WEIGHTED_BOUND);

  // Count the decisions the watched pair waits
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (ph_q) begin
      if (!watch_ready || watch_granted) wait_q <= '0;
      else if (counted && wait_q <= bound) wait_q <= wait_q + 1'b1;
    end
  end

  // Find the grant of the designated pairs
  logic strict_due;
  logic weighted_due;
  logic [WEIGHTED-1:0] weighted_granted;

  always_comb begin
    for (int c = 1; c < NUM_CLS; c++) begin
      for (int j = 0; j < K; j++) weighted_granted[(c-1)*K+j] = granted[c][j];
    end
  end

  assign strict_due = strict_on_q && ready[0][strict_at_q] && room[strict_at_q];
  assign weighted_due = weighted_on_q && weighted_ready[weighted_at_q] &&
      weighted_room[weighted_at_q] && !(now.vld && now.cls == '0);

  // Check the one-expression forms
  a_strict_designated :
  assert property (@(posedge clk_i) !rst_n || !ph_q || !strict_due || granted[0][strict_at_q]);

  a_weighted_designated :
  assert property (@(posedge clk_i)
    !rst_n || !ph_q || !weighted_due || weighted_granted[weighted_at_q]);

  a_grant_bound :
  assert property (@(posedge clk_i) !rst_n || wait_q <= bound);

  a_occ_slot :
  assert property (@(posedge clk_i)
    !rst_n || !ph_q || !started_q || occ_slot[CFG.slot_w-1:0] == logical[CFG.slot_w-1:0]);

`ifndef FORMAL
  // Report how far the run reached
  int unsigned strict_due_q;
  int unsigned weighted_due_q;
  int unsigned wait_max_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      strict_due_q   <= 0;
      weighted_due_q <= 0;
      wait_max_q     <= 0;
    end else if (ph_q) begin
      strict_due_q   <= strict_due_q + 32'(strict_due);
      weighted_due_q <= weighted_due_q + 32'(weighted_due);
      if (32'(wait_q) > wait_max_q) wait_max_q <= 32'(wait_q);
    end
  end

  final
    $display(
        "fv_grant_bound: %0d class-0 and %0d weighted designated pairs due, longest watched wait %0d",
        strict_due_q,
        weighted_due_q,
        wait_max_q
    );

  // Check the concurrent forms in simulation
  c_grant_bound :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ph_q && counted |=> wait_q <= $past(bound));

  c_strict_designated :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ph_q && strict_due |-> granted[0][strict_at_q]);

  c_weighted_designated :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ph_q && weighted_due |-> weighted_granted[weighted_at_q]);

  c_occ_slot :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ph_q && started_q |-> occ_slot[CFG.slot_w-1:0] == logical[CFG.slot_w-1:0]);
`endif

endmodule
