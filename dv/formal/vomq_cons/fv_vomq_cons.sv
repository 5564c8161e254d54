// VOMQ conservation and central order proof wrapper

module fv_vomq_cons
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_PROOF,
    localparam int unsigned K      = CFG.k,
    localparam int unsigned M      = CFG.m,
    localparam int unsigned P      = CFG.n * CFG.k,
    localparam int unsigned PORT_B = $clog2(P),
    localparam int unsigned J_B    = $clog2(CFG.k),
    localparam int unsigned CNT_B  = K * NUM_CLS * 4,
    localparam int unsigned FREE_W = P * (CNT_B + 2) + 24 + 1 + PORT_B + 1 + 2 * PORT_B + CLS_W
) (
    input logic              clk_i,
    input logic [FREE_W-1:0] free_i
);

  `include "fv_hold_rule.svh"

  localparam int unsigned DEPTH = CFG.vomq_depth;
  localparam int unsigned OCC_W = $clog2(DEPTH + 1);
  localparam int unsigned LAG = ALLOC_AHEAD + VOMQ_IN_OFS;
  localparam int unsigned LAUNCH_DELAY = GRANT_LEAD + VOMQ_IN_OFS;
  localparam int unsigned N_B = $clog2(CFG.n);
  localparam int unsigned HOLD_MAX = 1 + K * (DEPTH - 1);
  localparam int unsigned AGE_W = $clog2(HOLD_MAX + 1);
  localparam int unsigned MARK_BIT = SEQ_W - 1;
  localparam int unsigned FLOW_BIT = SEQ_W - 2;
  localparam int unsigned NUM_W = 2;

  typedef logic [SLOT_W_MAX-1:0] slot_t;

  // Cell handed from a grant to the VOMQ bank
  typedef struct packed {
    logic             vld;
    logic             vd;
    logic [J_B-1:0]   om;
    logic [N_B-1:0]   d;
    logic [CLS_W-1:0] cls;
    logic             mark;
    logic flow;
    logic [NUM_W-1:0] num;
  } cell_t;

  // Reference schedule, written from the stage table
  function automatic int unsigned frame(input int unsigned t);
    return (t / K) % M;
  endfunction

  function automatic int unsigned cp_of(input int unsigned x, input int unsigned t);
    int unsigned i;
    int unsigned s;
    i = x / CFG.n;
    s = x % CFG.n;
    return ((s + t + (frame(t) ^ i)) % M) * K + (i + t) % K;
  endfunction

  // Port that feeds central point (r,p) in slot t
  function automatic int unsigned feeder(input int unsigned r, input int unsigned p,
                                         input int unsigned t);
    int unsigned i;
    int unsigned s;
    i = (p + K - t % K) % K;
    s = (r + 2 * M - t % M - (frame(t) ^ i)) % M;
    return i * CFG.n + s;
  endfunction

  // Slots from VOMQ entry to service when the VOMQ is empty
  function automatic int unsigned wait_of(input int unsigned i, input int unsigned j);
    return ((i + 2 * K - j - 1) % K) + 1;
  endfunction

  // Split the free inputs
  cnt_rpt_t [P-1:0] cnt;
  logic [2:0][7:0] weight;
  logic [P-1:0] void_in;
  logic [P-1:0][N_B-1:0] port_in;
  logic pick_now;
  logic [PORT_B-1:0] pick_port;
  logic take;
  logic [PORT_B-1:0] flow_src_in;
  logic [PORT_B-1:0] flow_dst_in;
  logic [CLS_W-1:0] flow_cls_in;

  always_comb begin
    int unsigned b;
    b   = 0;
    cnt = '0;
    for (int x = 0; x < P; x++) begin
      for (int j = 0; j < K; j++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          cnt[x][j][c].cells = free_i[b+2+:2];
          cnt[x][j][c].flows = free_i[b+:2];
          b += 4;
        end
      end
      void_in[x] = free_i[b];
      port_in[x] = N_B'(free_i[b+1]);
      b += 2;
    end
    weight      = free_i[b+:24];
    pick_now    = free_i[b+24];
    pick_port   = free_i[b+25+:PORT_B];
    take        = free_i[b+25+PORT_B];
    flow_src_in = free_i[b+26+PORT_B+:PORT_B];
    flow_dst_in = free_i[b+26+2*PORT_B+:PORT_B];
    flow_cls_in = free_i[b+26+3*PORT_B+:CLS_W];
  end

  // Reset for the first cycles, then a free-running time base
  logic  rst_n;
  slot_t slot_q;
  logic  ph_q;
  tb_t   tb;

  fv_timebase u_timebase (
      .clk_i  (clk_i),
      .start_i('0),
      .rst_no (rst_n),
      .tb_o   (tb)
  );

  assign slot_q = tb.slot;
  assign ph_q   = tb.ph;

  // Allocator
  grant_t [P-1:0] grant;
  logic [M-1:0][K-1:0][K-1:0][5:0] alloc_occ;
  slot_t alloc_occ_slot;

  msf_slot_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .tb_i      (tb),
      .weight_i  (weight),
      .cnt_i     (cnt),
      .grant_o   (grant),
      .occ_o     (alloc_occ),
      .occ_slot_o(alloc_occ_slot)
  );

  // Watched cell and watched flow
  logic mark_live_q;
  logic [PORT_B-1:0] mark_cp_q;
  slot_t mark_dep_q;
  cell_t mark_cell_q;
  logic [PORT_B-1:0] mark_src_q;

  logic [PORT_B-1:0] flow_src_q;
  logic [PORT_B-1:0] flow_dst_q;
  logic [CLS_W-1:0] flow_cls_q;
  logic [AGE_W-1:0] flow_age_q;
  logic [AGE_W-1:0] flow_hold_q;
  logic flow_any_q;
  logic [NUM_W-1:0] flow_num_q;
  logic [NUM_W-1:0] flow_next_q;

  // Turn the grants of this real slot into cells of logical slot T
  cell_t [P-1:0] new_cell;
  int unsigned logic_t;
  logic flow_ok;

  always_comb begin
    logic_t = 32'(slot_q) + GRANT_LEAD;
    flow_ok = !flow_any_q || fv_hold_admits(
        32'(flow_age_q) + 1, 32'(flow_hold_q), 32'(grant[flow_src_q].q), K
    );
    for (int x = 0; x < P; x++) begin
      new_cell[x].vld  = grant[x].vld;
      new_cell[x].vd   = void_in[x];
      new_cell[x].om   = J_B'(grant[x].om);
      new_cell[x].d    = port_in[x];
      new_cell[x].cls  = grant[x].cls;
      new_cell[x].mark = !mark_live_q && pick_now && pick_port == PORT_B'(x);
      new_cell[x].flow = 1'b0;
      new_cell[x].num  = flow_num_q;
      if (grant[x].vld && PORT_B'(x) == flow_src_q && take && flow_ok &&
          new_cell[x].om == J_B'(flow_dst_q >> N_B) && grant[x].cls == flow_cls_q) begin
        new_cell[x].flow = 1'b1;
        new_cell[x].vd   = 1'b0;
        new_cell[x].d    = N_B'(flow_dst_q);
      end
    end
  end

  logic [P-1:0] new_cell_vld;
  logic [P-1:0] new_cell_mark;

  always_comb begin
    for (int x = 0; x < P; x++) begin
      new_cell_vld[x]  = new_cell[x].vld;
      new_cell_mark[x] = new_cell[x].mark;
    end
  end

  // Carry cells to the bank input of logical slot T + 1
  cell_t [LAUNCH_DELAY-1:0][P-1:0] line_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      line_q      <= '0;
      mark_cp_q   <= '0;
      mark_dep_q  <= '0;
      mark_cell_q <= '0;
      mark_src_q  <= '0;
      flow_src_q  <= flow_src_in;
      flow_dst_q  <= flow_dst_in;
      flow_cls_q  <= flow_cls_in;
      flow_age_q  <= '0;
      flow_hold_q <= '0;
      flow_any_q  <= 1'b0;
      flow_num_q  <= '0;
    end else if (ph_q) begin
      line_q <= {line_q[LAUNCH_DELAY-2:0], new_cell};
      for (int x = 0; x < P; x++) begin
        if (new_cell[x].vld && new_cell[x].mark) begin
          mark_cp_q <= PORT_B'(cp_of(x, logic_t));
          mark_dep_q <= slot_t'(logic_t + wait_of(
              x / CFG.n, 32'(grant[x].om)
          ) + K * 32'(grant[x].q));
          mark_cell_q <= new_cell[x];
          mark_src_q <= PORT_B'(x);
        end
      end
      if (new_cell[flow_src_q].vld && new_cell[flow_src_q].flow) begin
        flow_age_q  <= '0;
        flow_hold_q <= AGE_W'(grant[flow_src_q].q);
        flow_any_q  <= 1'b1;
        flow_num_q  <= flow_num_q + 1'b1;
      end else if (32'(flow_age_q) < HOLD_MAX) begin
        flow_age_q <= flow_age_q + 1'b1;
      end
    end
  end

  // Feed each bank from the port the schedule connects to it
  link_t [P-1:0] bank_in;
  cell_t [P-1:0] arriving;
  hdr_t [P-1:0] arriving_hdr;
  route_t [P-1:0] arriving_route;
  meta_t [P-1:0] arriving_meta;
  logic [P-1:0][PORT_B-1:0] arriving_src;

  always_comb begin
    int unsigned t;
    t = 32'(slot_q) - VOMQ_IN_OFS;
    for (int cp = 0; cp < P; cp++) begin
      arriving_src[cp] = PORT_B'(feeder(cp / K, cp % K, t));
      arriving[cp]     = line_q[LAUNCH_DELAY-1][arriving_src[cp]];
    end
    for (int cp = 0; cp < P; cp++) begin
      arriving_route[cp].vd = arriving[cp].vd;
      arriving_route[cp].drp = 1'b0;
      arriving_route[cp].dst = PORT_W'({arriving[cp].om, arriving[cp].d});
      arriving_route[cp].src = PORT_W'(arriving_src[cp]);
      arriving_route[cp].cls = arriving[cp].cls;
      arriving_meta[cp].seq = '0;
      arriving_meta[cp].seq[MARK_BIT] = arriving[cp].mark;
      arriving_meta[cp].seq[FLOW_BIT] = arriving[cp].flow;
      arriving_meta[cp].seq[NUM_W-1:0] = arriving[cp].num;
      arriving_meta[cp].err = 1'b0;
      bank_in[cp].vld = arriving[cp].vld;
      bank_in[cp].sop = arriving[cp].vld && !ph_q;
      bank_in[cp].hdr = arriving_hdr[cp];
      bank_in[cp].beat = '0;
    end
  end

  // VOMQ banks
  link_t [P-1:0] bank_out;
  logic [P-1:0][K-1:0][5:0] bank_occ;
  slot_t [P-1:0] bank_occ_slot;

  for (genvar cp = 0; cp < P; cp++) begin : g_cp
    msf_hdr_enc u_enc (
        .route_i(arriving_route[cp]),
        .meta_i (arriving_meta[cp]),
        .hdr_o  (arriving_hdr[cp])
    );

    // The proof counts no bank events
    // verilator lint_off PINCONNECTEMPTY
    msf_vomq_bank #(
        .CFG(CFG)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .com_in_idx_i(MOD_W'(cp % K)),
        .tb_i        (tb),
        .in_i        (bank_in[cp]),
        .out_o       (bank_out[cp]),
        .occ_o       (bank_occ[cp]),
        .occ_slot_o  (bank_occ_slot[cp]),
        .ev_o        ()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // Departures seen at the bank outputs, first beat in phase 0
  logic [P-1:0] leave;
  logic [P-1:0] leave_mark;
  logic [P-1:0] leave_flow;
  logic [P-1:0] expect_mark;
  logic mark_fields_ok;
  logic flow_order_ok;
  logic [NUM_W-1:0] flow_next;

  always_comb begin
    mark_fields_ok = 1'b1;
    flow_order_ok = 1'b1;
    flow_next = flow_next_q;
    for (int cp = 0; cp < P; cp++) begin
      leave[cp] = !ph_q && bank_out[cp].vld && bank_out[cp].sop;
      leave_mark[cp] = leave[cp] && bank_out[cp].hdr.mt.m.seq[MARK_BIT];
      leave_flow[cp] = leave[cp] && bank_out[cp].hdr.mt.m.seq[FLOW_BIT];
      expect_mark[cp] = !ph_q && mark_live_q && PORT_B'(cp) == mark_cp_q &&
          slot_q == mark_dep_q + slot_t'(VOMQ_OUT_OFS);
      if (leave_mark[cp]) begin
        mark_fields_ok &= bank_out[cp].hdr.ra.r == route_t'{
            vd: mark_cell_q.vd,
            drp: 1'b0,
            dst: PORT_W'({mark_cell_q.om, mark_cell_q.d}),
            src: PORT_W'(mark_src_q),
            cls: mark_cell_q.cls
        };
      end
      if (leave_flow[cp]) begin
        flow_order_ok &= bank_out[cp].hdr.mt.m.seq[NUM_W-1:0] == flow_next;
        flow_next = flow_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      mark_live_q <= 1'b0;
      flow_next_q <= '0;
    end else begin
      if (|leave_mark) mark_live_q <= 1'b0;
      if (ph_q && |(new_cell_vld & new_cell_mark)) mark_live_q <= 1'b1;
      flow_next_q <= flow_next;
    end
  end

  // Allocator counts delayed to the bank's view of the same logical slot
  logic [LAG-1:0][M-1:0][K-1:0][K-1:0][5:0] occ_line_q;
  slot_t [LAG-1:0] occ_slot_line_q;
  logic [LAG+1:0] occ_age_q;
  logic occ_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      occ_age_q <= '0;
    end else if (ph_q) begin
      occ_line_q      <= {occ_line_q[LAG-2:0], alloc_occ};
      occ_slot_line_q <= {occ_slot_line_q[LAG-2:0], alloc_occ_slot};
      occ_age_q       <= {occ_age_q[LAG:0], 1'b1};
    end
  end

  always_comb begin
    // The allocator counts slots on its own narrower width
    occ_ok = bank_occ_slot[0][CFG.slot_w-1:0] == occ_slot_line_q[LAG-1][CFG.slot_w-1:0];
    for (int cp = 0; cp < P; cp++) begin
      occ_ok &= bank_occ_slot[cp] == bank_occ_slot[0];
      for (int j = 0; j < K; j++) occ_ok &= bank_occ[cp][j] == occ_line_q[LAG-1][cp/K][cp%K][j];
    end
  end

  logic grant_room;

  always_comb begin
    grant_room = 1'b1;
    for (int x = 0; x < P; x++) grant_room &= !grant[x].vld || 32'(grant[x].q) < DEPTH;
  end

  // Check the one-expression forms
  a_mark_slot :
  assert property (@(posedge clk_i) !rst_n || leave_mark == expect_mark);

  a_mark_fields :
  assert property (@(posedge clk_i) !rst_n || mark_fields_ok);

  a_occ_agree :
  assert property (@(posedge clk_i) !rst_n || !occ_age_q[LAG+1] || occ_ok);

  a_grant_room :
  assert property (@(posedge clk_i) !rst_n || grant_room);

  a_flow_order :
  assert property (@(posedge clk_i) !rst_n || flow_order_ok);

`ifndef FORMAL
  // Check the concurrent forms in simulation
  c_mark_slot :
  assert property (@(posedge clk_i) disable iff (!rst_n) $fell(
      mark_live_q
  ) |-> $past(
      slot_q
  ) == mark_dep_q + slot_t'(VOMQ_OUT_OFS) && $past(
      leave_mark
  ) == (P'(1) << mark_cp_q));

  c_mark_due :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      mark_live_q |-> slot_q != mark_dep_q + slot_t'(VOMQ_OUT_OFS + 1));

  c_mark_once :
  assert property (@(posedge clk_i) disable iff (!rst_n) !mark_live_q |-> leave_mark == '0);

  c_occ_agree :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      occ_age_q[LAG+1] |-> bank_occ_slot[0][CFG.slot_w-1:0] == $past(
      alloc_occ_slot[CFG.slot_w-1:0], 2 * LAG
  ) && bank_occ == $past(
      alloc_occ, 2 * LAG
  ));

  for (genvar x = 0; x < P; x++) begin : g_grant
    c_grant_room :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        grant[x].vld |-> 32'(grant[x].q) < DEPTH);
  end

  c_mark_fields :
  assert property (@(posedge clk_i) disable iff (!rst_n) |leave_mark |-> mark_fields_ok);

  c_flow_single :
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(leave_flow));

  c_flow_order :
  assert property (@(posedge clk_i) disable iff (!rst_n) |leave_flow |-> flow_order_ok);
`endif

endmodule
