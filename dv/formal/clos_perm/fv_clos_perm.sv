// Clos core schedule proof wrapper

module fv_clos_perm
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_PROOF,
    localparam int unsigned K      = CFG.k,
    localparam int unsigned M      = CFG.m,
    localparam int unsigned P      = CFG.n * CFG.k,
    localparam int unsigned KM     = CFG.k * CFG.m,
    localparam int unsigned PORT_B = $clog2(P),
    localparam int unsigned DATA_B = 2,
    localparam int unsigned FREE_W = 3 * P * (1 + DATA_B)
) (
    input logic              clk_i,
    input logic [FREE_W-1:0] free_i
);

  localparam int unsigned TAG_W = PORT_B + DATA_B;
  localparam int unsigned AGE_W = $clog2(KM + 1);

  typedef logic [TAG_W-1:0] tag_t;

  typedef struct packed {
    logic vld;
    logic sop;
    tag_t tag;
  } fv_link_t;

  typedef struct packed {
    struct packed {
      logic vld;
      tag_t tag;
    } b;
  } fv_msg_t;

  // Reference schedule, written from the stage table
  function automatic int unsigned frame(input int unsigned t);
    return (t / K) % M;
  endfunction

  function automatic int unsigned im_row(input int unsigned i, input int unsigned s,
                                        input int unsigned t);
    return (s + t + (frame(t) ^ i)) % M;
  endfunction

  function automatic int unsigned cim_col(input int unsigned i, input int unsigned t);
    return (i + t) % K;
  endfunction

  function automatic int unsigned com_om(input int unsigned p, input int unsigned t);
    return (p + K - t % K) % K;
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

  // Reset for the first cycles, and slots counted independently of the core
  logic                  rst_n;
  tb_t                   fv_tb;
  logic [SLOT_W_MAX-1:0] slot_q;
  logic                  ph_q;

  fv_timebase u_timebase (
      .clk_i  (clk_i),
      .start_i('0),
      .rst_no (rst_n),
      .tb_o   (fv_tb)
  );

  assign slot_q = fv_tb.slot;
  assign ph_q   = fv_tb.ph;

  // Tag every cell and message with its source and free data bits
  fv_link_t [P-1:0] launch;
  fv_link_t [P-1:0] cp_out;
  fv_msg_t [P-1:0] req;
  fv_msg_t [K-1:0][CFG.n-1:0] om_crd;

  always_comb begin
    for (int x = 0; x < P; x++) begin
      launch[x].vld = free_i[x*3*(1+DATA_B)];
      launch[x].sop = 1'b0;
      launch[x].tag = {PORT_B'(x), free_i[x*3*(1+DATA_B)+1+:DATA_B]};
      cp_out[x].vld = free_i[x*3*(1+DATA_B)+1+DATA_B];
      cp_out[x].sop = 1'b0;
      cp_out[x].tag = {PORT_B'(x), free_i[x*3*(1+DATA_B)+2+DATA_B+:DATA_B]};
      req[x].b.vld  = free_i[x*3*(1+DATA_B)+2+2*DATA_B];
      req[x].b.tag  = {PORT_B'(x), free_i[x*3*(1+DATA_B)+3+2*DATA_B+:DATA_B]};
    end
    for (int j = 0; j < K; j++) begin
      for (int s = 0; s < CFG.n; s++) begin
        om_crd[j][s].b.vld = cp_out[j*CFG.n+s].vld ^ launch[j*CFG.n+s].vld;
        om_crd[j][s].b.tag = {
          PORT_B'(j * CFG.n + s),
          req[j*CFG.n+s].b.tag[DATA_B-1:0] ^ launch[j*CFG.n+s].tag[DATA_B-1:0]
        };
      end
    end
  end

  tb_t tb;
  fv_link_t [P-1:0] cp_in;
  fv_link_t [K-1:0][M-1:0] om_in;
  fv_msg_t [K-1:0][CFG.n-1:0] om_req;
  fv_msg_t [P-1:0] crd;

  msf_clos_core #(
      .CFG      (CFG),
      .link_t   (fv_link_t),
      .req_word_t(fv_msg_t),
      .crd_word_t(fv_msg_t)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .tb_o    (tb),
      .launch_i(launch),
      .cp_in_o (cp_in),
      .cp_out_i(cp_out),
      .om_in_o (om_in),
      .req_i   (req),
      .om_req_o(om_req),
      .om_crd_i(om_crd),
      .crd_o   (crd)
  );

  // Delay the cells two cycles and the lane words two slots, cycle by cycle
  fv_link_t [1:0][P-1:0] launch_q;
  fv_link_t [1:0][P-1:0] cp_out_q;
  logic [1:0][SLOT_W_MAX-1:0] cell_slot_q;
  logic [2:0] cell_age_q;
  fv_msg_t [3:0][P-1:0] req_q;
  fv_msg_t [3:0][K-1:0][CFG.n-1:0] crd_q;
  logic [3:0][SLOT_W_MAX-1:0] msg_slot_q;
  logic [3:0] msg_age_q;

  always_ff @(posedge clk_i) begin
    launch_q    <= {launch_q[0], launch};
    cp_out_q    <= {cp_out_q[0], cp_out};
    cell_slot_q <= {cell_slot_q[0], slot_q};
    if (!rst_n) begin
      cell_age_q <= '0;
      msg_age_q  <= '0;
    end else begin
      cell_age_q <= {cell_age_q[1:0], 1'b1};
      msg_age_q  <= {msg_age_q[2:0], 1'b1};
    end
    req_q      <= {req_q[2:0], req};
    crd_q      <= {crd_q[2:0], om_crd};
    msg_slot_q <= {msg_slot_q[2:0], slot_q};
  end

  // Expected outputs from the reference schedule
  logic cells_ready;
  logic msgs_ready;
  fv_link_t [P-1:0] cp_in_exp;
  fv_link_t [K-1:0][M-1:0] om_in_exp;
  fv_msg_t [K-1:0][CFG.n-1:0] om_req_exp;
  fv_msg_t [P-1:0] crd_exp;

  assign cells_ready = rst_n && cell_age_q[1];
  assign msgs_ready  = rst_n && msg_age_q[3];

  always_comb begin
    int unsigned t;
    int unsigned service;
    int unsigned x;
    t          = 32'(cell_slot_q[1]);
    service    = 32'(cell_slot_q[1] - SLOT_W_MAX'(VOMQ_OUT_OFS));
    om_in_exp  = '0;
    om_req_exp = '0;
    crd_exp    = '0;
    for (int unsigned r = 0; r < M; r++) begin
      for (int unsigned p = 0; p < K; p++) begin
        cp_in_exp[r*K+p] = launch_q[1][feeder(r, p, t)];
        om_in_exp[com_om(p, service)][r] = cp_out_q[1][r*K+p];
      end
    end
    t = 32'(msg_slot_q[3]);
    for (int unsigned i = 0; i < K; i++) begin
      for (int unsigned s = 0; s < CFG.n; s++) begin
        x = i * CFG.n + s;
        om_req_exp[cim_col(i, t)][im_row(i, s, t)] = req_q[3][x];
        crd_exp[x] = crd_q[2][cim_col(i, t)][s];
      end
    end
  end

  // Payload matters only with valid, because link data has no reset
  function automatic logic same_cell(input fv_link_t seen, input fv_link_t want);
    return seen.vld == want.vld && (!want.vld || seen.tag == want.tag);
  endfunction

  logic cim_match;
  logic com_match;
  logic lane_match;

  always_comb begin
    cim_match = 1'b1;
    com_match = 1'b1;
    for (int x = 0; x < P; x++) cim_match &= same_cell(cp_in[x], cp_in_exp[x]);
    for (int j = 0; j < K; j++) begin
      for (int r = 0; r < M; r++) com_match &= same_cell(om_in[j][r], om_in_exp[j][r]);
    end
    lane_match = om_req == om_req_exp && crd == crd_exp;
  end

  // Distinct sources at every stage output
  function automatic logic distinct(input logic [P-1:0][PORT_B-1:0] src);
    logic [P-1:0] seen;
    seen = '0;
    for (int x = 0; x < P; x++) seen[src[x]] = 1'b1;
    return &seen;
  endfunction

  logic [P-1:0][PORT_B-1:0] cp_in_src;
  logic [P-1:0][PORT_B-1:0] om_in_src;
  logic [P-1:0][PORT_B-1:0] om_req_src;
  logic [P-1:0][PORT_B-1:0] crd_src;

  always_comb begin
    for (int x = 0; x < P; x++) begin
      cp_in_src[x]  = cp_in[x].tag[TAG_W-1-:PORT_B];
      om_in_src[x]  = om_in[x/M][x%M].tag[TAG_W-1-:PORT_B];
      om_req_src[x] = om_req[x/CFG.n][x%CFG.n].b.tag[TAG_W-1-:PORT_B];
      crd_src[x]    = crd[x].b.tag[TAG_W-1-:PORT_B];
    end
  end

  // Age of each (input port, central point) pair since its last visit
  logic [P-1:0][P-1:0][AGE_W-1:0] since_q;
  logic visit_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      since_q <= '0;
    end else if (cells_ready && ph_q) begin
      for (int x = 0; x < P; x++) begin
        for (int cp = 0; cp < P; cp++) begin
          if (32'(cp_in_src[cp]) == x) since_q[x][cp] <= '0;
          else if (32'(since_q[x][cp]) < KM) since_q[x][cp] <= since_q[x][cp] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    visit_ok = 1'b1;
    for (int x = 0; x < P; x++) begin
      for (int cp = 0; cp < P; cp++) visit_ok &= 32'(since_q[x][cp]) < KM;
    end
  end

  logic all_launched;
  logic all_served;
  logic all_arrived;

  always_comb begin
    all_launched = 1'b1;
    all_served   = 1'b1;
    all_arrived  = 1'b1;
    for (int x = 0; x < P; x++) begin
      all_launched &= launch_q[1][x].vld;
      all_served &= cp_out_q[1][x].vld;
      all_arrived &= cp_in[x].vld;
    end
  end

  // Check the one-expression forms
  a_slot_count :
  assert property (@(posedge clk_i) !rst_n || (tb.slot == slot_q && tb.ph == ph_q));

  a_im_cim_route :
  assert property (@(posedge clk_i) !cells_ready || cim_match);

  a_im_cim_perm :
  assert property (@(posedge clk_i) !cells_ready || distinct(cp_in_src));

  a_im_cim_full :
  assert property (@(posedge clk_i) !cells_ready || !all_launched || all_arrived);

  a_com_route :
  assert property (@(posedge clk_i) !cells_ready || com_match);

  a_com_perm :
  assert property (@(posedge clk_i) !cells_ready || !all_served || distinct(om_in_src));

  a_lane_route :
  assert property (@(posedge clk_i) !msgs_ready || lane_match);

  a_lane_perm :
  assert property (@(posedge clk_i) !msgs_ready || (distinct(om_req_src) && distinct(crd_src)));

  a_visit_all :
  assert property (@(posedge clk_i) !rst_n || visit_ok);

`ifndef FORMAL
  // Check the concurrent forms in simulation
  logic [P-1:0][P-1:0] visited_q;
  logic [$clog2(KM)-1:0] window_q;

  for (genvar x = 0; x < P; x++) begin : g_port
    c_cell_route :
    assert property (@(posedge clk_i) disable iff (!rst_n) launch[x].vld |-> ##2 cp_in[$past(
        feeder_of(x, tb.slot), 2
    )].vld && cp_in[$past(
        feeder_of(x, tb.slot), 2
    )].tag == $past(
        launch[x].tag, 2
    ));

    c_req_route :
    assert property (@(posedge clk_i) disable iff (!rst_n) req[x].b.vld |-> ##4
        om_req[cim_col(
        x/CFG.n, $past(tb.slot, 4)
    )][im_row(
        x/CFG.n, x%CFG.n, $past(tb.slot, 4)
    )] == $past(
        req[x], 4
    ));
  end

  function automatic int unsigned feeder_of(input int unsigned x, input logic [SLOT_W_MAX-1:0] t);
    return im_row(x / CFG.n, x % CFG.n, 32'(t)) * K + cim_col(x / CFG.n, 32'(t));
  endfunction

  for (genvar cp = 0; cp < P; cp++) begin : g_cp
    c_com_route :
    assert property (@(posedge clk_i) disable iff (!rst_n) cp_out[cp].vld |-> ##2 om_in[com_om(
        cp%K, 32'($past(tb.slot, 2))+KM-VOMQ_OUT_OFS
    )][cp/K].vld && om_in[com_om(
        cp%K, 32'($past(tb.slot, 2))+KM-VOMQ_OUT_OFS
    )][cp/K].tag == $past(
        cp_out[cp].tag, 2
    ));
  end

  for (genvar j = 0; j < K; j++) begin : g_om
    for (genvar s = 0; s < CFG.n; s++) begin : g_crd
      c_crd_route :
      assert property (@(posedge clk_i) disable iff (!rst_n) $past(rst_n) |-> ##3 crd[((j+K-32'($past(
          tb.slot, 4
      ))%K)%K)*CFG.n+s] == $past(
          om_crd[j][s], 3
      ));
    end
  end

  c_slot_count :
  assert property (@(posedge clk_i) disable iff (!rst_n) $past(
      rst_n
  ) |-> tb.ph != $past(
      tb.ph
  ) && tb.slot == $past(
      tb.slot
  ) + SLOT_W_MAX'($past(
      tb.ph
  )));

  c_stage_perm :
  assert property (@(posedge clk_i) disable iff (!rst_n) cells_ready |-> distinct(
      cp_in_src
  ) ##0 (!all_served || distinct(
      om_in_src
  )));

  c_lane_perm :
  assert property (@(posedge clk_i) disable iff (!rst_n) msgs_ready |-> distinct(
      om_req_src
  ) && distinct(
      crd_src
  ));

  // Every input meets every central point in each window of k m slots
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      visited_q <= '0;
      window_q  <= '0;
    end else if (cells_ready && ph_q) begin
      window_q <= window_q + 1'b1;
      for (int cp = 0; cp < P; cp++) begin
        if (window_q == '0) visited_q[cp] <= P'(1) << cp_in_src[cp];
        else visited_q[cp][cp_in_src[cp]] <= 1'b1;
      end
    end
  end

  c_visit_window :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      cells_ready && ph_q && window_q == '0 && $past(
      cells_ready, 2 * KM
  ) |-> &visited_q);
`endif

endmodule
