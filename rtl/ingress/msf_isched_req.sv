// Scheduler request messages

module msf_isched_req
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG       = CFG_64,
    parameter  type         req_msg_t = msf_pkg::req_msg_t,
    localparam int unsigned P         = CFG.n * CFG.k,
    localparam int unsigned NV        = P * NUM_CLS,
    localparam int unsigned VI_W      = $clog2(NV),
    localparam int unsigned OI_W      = $clog2(P),
    localparam int unsigned K_W       = CFG.k > 1 ? $clog2(CFG.k) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic     [PORT_W-1:0] port_idx_i,
    input  tb_t                   tb_i,
    input  logic                  init_i,
    input  logic     [    VI_W:0] init_idx_i,
    input  logic     [       7:0] resync_interval_i,
    // Changed counters
    input  logic                  chg_req_i,
    input  logic     [  VI_W-1:0] chg_req_voq_i,
    input  logic                  chg_ret_i,
    input  logic     [  VI_W-1:0] chg_ret_voq_i,
    input  logic                  chg_iuse_i,
    input  logic     [  OI_W-1:0] chg_iuse_out_i,
    input  logic                  chg_iret_i,
    input  logic     [  OI_W-1:0] chg_iret_out_i,
    // Counter read, address in phase 0, data in phase 1
    output logic                  msg_re_o,
    output req_ctr_e              msg_ctr_o,
    output logic     [  VI_W-1:0] msg_idx_o,
    input  logic     [ CTR_W-1:0] msg_val_i,
    output req_msg_t              req_o
);

  localparam int unsigned N = CFG.n;
  localparam int unsigned NC = 10 * N;  // counters per OM
  localparam int unsigned CI_W = $clog2(NC);
  localparam int unsigned D_W = N > 1 ? $clog2(N) : 1;
  localparam int unsigned N_SH = $clog2(CFG.n);
  localparam int unsigned MSG_OFS = 2;  // selection runs two slots ahead

  typedef logic [CTR_W-1:0] ctr_t;

  logic           ph;
  logic [K_W-1:0] im_idx;

  assign ph = tb_i.ph;
  assign im_idx = K_W'(port_idx_i >> N_SH);

  // Counters changed since last sent
  logic      [   NV-1:0]           pend_req_q;
  logic      [   NV-1:0]           pend_ret_q;
  logic      [    P-1:0]           pend_iuse_q;
  logic      [    P-1:0]           pend_iret_q;

  logic      [CFG.k-1:0][  NC-1:0] om_pend;
  logic      [CFG.k-1:0][CI_W-1:0] om_idx;
  logic      [CFG.k-1:0]           om_vld;
  logic      [CFG.k-1:0]           om_adv;
  logic      [CFG.k-1:0][  NC-1:0] unused_gnt;
  logic      [CFG.k-1:0]           iuse_any;
  logic      [CFG.k-1:0][ D_W-1:0] iuse_first;

  logic      [CFG.k-1:0][     7:0] resync_cnt_q;
  logic      [CFG.k-1:0][CI_W-1:0] abs_ptr_q;

  logic      [  K_W-1:0]           sel_om;
  logic                            sel_abs;
  logic      [ CI_W-1:0]           sel_idx;
  logic                            sel_vld;

  logic                            m0_vld_q;
  logic                            m0_abs_q;
  logic      [  K_W-1:0]           m0_om_q;
  logic      [ CI_W-1:0]           m0_idx_q;
  req_ctr_e                        m0_ctr;
  logic      [  D_W-1:0]           m0_d;
  logic      [CLS_W-1:0]           m0_cls;
  logic                            m0_voq_ctr;

  logic                            m1_vld_q;
  logic                            m1_abs_q;
  req_ctr_e                        m1_ctr_q;
  logic      [ OI_W-1:0]           m1_out_q;
  logic      [CLS_W-1:0]           m1_cls_q;
  logic      [ VI_W-1:0]           m1_voq_q;

  logic                            sent_voq_re;
  logic      [   VI_W:0]           sent_voq_raddr;
  ctr_t                            sent_voq_rdata;
  logic                            sent_voq_we;
  logic      [   VI_W:0]           sent_voq_waddr;
  ctr_t                            sent_voq_wdata;
  logic                            sent_out_re;
  logic      [   OI_W:0]           sent_out_raddr;
  ctr_t                            sent_out_rdata;
  logic                            sent_out_we;
  logic      [   OI_W:0]           sent_out_waddr;
  ctr_t                            sent_out_wdata;

  ctr_t                            sent;
  req_body_t                       body;
  req_msg_t                        msg;
  req_msg_t                        req_q;

  // Gather the pending counters of every OM
  for (genvar j = 0; j < CFG.k; j++) begin : g_om
    for (genvar d = 0; d < N; d++) begin : g_out
      for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
        assign om_pend[j][d*NUM_CLS+c]     = pend_req_q[((j*N)+d)*NUM_CLS+c];
        assign om_pend[j][4*N+d*NUM_CLS+c] = pend_ret_q[((j*N)+d)*NUM_CLS+c];
      end
      assign om_pend[j][8*N+d] = pend_iuse_q[j*N+d];
      assign om_pend[j][9*N+d] = pend_iret_q[j*N+d];
    end

    msf_rr_arb #(
        .N(NC)
    ) u_arb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (om_pend[j]),
        .adv_i (om_adv[j]),
        .gnt_o (unused_gnt[j]),
        .idx_o (om_idx[j]),
        .vld_o (om_vld[j])
    );

    // Find the first pending idle use of the OM
    always_comb begin
      iuse_any[j]   = 1'b0;
      iuse_first[j] = '0;
      for (int d = N - 1; d >= 0; d--) begin
        if (pend_iuse_q[j*N+d]) begin
          iuse_any[j]   = 1'b1;
          iuse_first[j] = D_W'(d);
        end
      end
    end

    assign om_adv[j] = ph && !init_i && !sel_abs && !iuse_any[j] && sel_om == K_W'(j);
  end

  // Select the counter in phase 1, two slots ahead of its lane slot
  // A pending idle use goes before any other counter of its OM, so that a
  // return never reaches the OM ahead of the idle use it rests on.
  assign sel_om  = K_W'(tb_i.slot) + im_idx + K_W'(MSG_OFS);
  assign sel_abs = resync_cnt_q[sel_om] == '0;
  always_comb begin
    if (sel_abs) begin
      sel_idx = abs_ptr_q[sel_om];
    end else if (iuse_any[sel_om]) begin
      sel_idx = CI_W'(8 * N + 32'(iuse_first[sel_om]));
    end else begin
      sel_idx = om_idx[sel_om];
    end
  end
  assign sel_vld = sel_abs || om_vld[sel_om];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_cnt_q <= '0;
      abs_ptr_q    <= '0;
      m0_vld_q     <= 1'b0;
      m0_abs_q     <= 1'b0;
      m0_om_q      <= '0;
      m0_idx_q     <= '0;
    end else if (ph) begin
      m0_vld_q <= sel_vld && !init_i;
      m0_abs_q <= sel_abs;
      m0_om_q  <= sel_om;
      m0_idx_q <= sel_idx;
      if (!init_i) begin
        resync_cnt_q[sel_om] <= sel_abs ? resync_interval_i - (resync_interval_i != '0)
                                        : resync_cnt_q[sel_om] - 1'b1;
        if (sel_abs) begin
          abs_ptr_q[sel_om] <= (32'(abs_ptr_q[sel_om]) == NC - 1) ? '0 : abs_ptr_q[sel_om] + 1'b1;
        end
      end
    end
  end

  // Decode the counter index
  always_comb begin
    m0_d       = '0;
    m0_cls     = '0;
    m0_voq_ctr = 1'b1;
    if (32'(m0_idx_q) < 4 * N) begin
      m0_ctr = RCTR_REQ;
      {m0_d, m0_cls} = (D_W + CLS_W)'(m0_idx_q);
    end else if (32'(m0_idx_q) < 8 * N) begin
      m0_ctr = RCTR_RET;
      {m0_d, m0_cls} = (D_W + CLS_W)'(32'(m0_idx_q) - 4 * N);
    end else if (32'(m0_idx_q) < 9 * N) begin
      m0_ctr     = RCTR_IUSE;
      m0_d       = D_W'(32'(m0_idx_q) - 8 * N);
      m0_voq_ctr = 1'b0;
    end else begin
      m0_ctr     = RCTR_IRET;
      m0_d       = D_W'(32'(m0_idx_q) - 9 * N);
      m0_voq_ctr = 1'b0;
    end
  end

  // Read the counter and its last sent value in phase 0
  assign msg_re_o       = !ph && m0_vld_q && !init_i;
  assign msg_ctr_o      = m0_ctr;
  assign msg_idx_o      = m0_voq_ctr ? VI_W'({m0_om_q, m0_d, m0_cls}) : VI_W'({m0_om_q, m0_d});

  assign sent_voq_re    = msg_re_o && m0_voq_ctr;
  assign sent_voq_raddr = {m0_ctr == RCTR_RET, m0_om_q, m0_d, m0_cls};
  assign sent_out_re    = msg_re_o && !m0_voq_ctr;
  assign sent_out_raddr = {m0_ctr == RCTR_IRET, m0_om_q, m0_d};

  msf_isched_table #(
      .WIDTH(CTR_W),
      .DEPTH(2 * NV),
      .READS(1)
  ) u_sent_voq_tbl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (sent_voq_re),
      .raddr_i(sent_voq_raddr),
      .rdata_o(sent_voq_rdata),
      .we_i   (sent_voq_we),
      .waddr_i(sent_voq_waddr),
      .wdata_i(sent_voq_wdata)
  );

  msf_isched_table #(
      .WIDTH(CTR_W),
      .DEPTH(2 * P),
      .READS(1)
  ) u_sent_out_tbl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (sent_out_re),
      .raddr_i(sent_out_raddr),
      .rdata_o(sent_out_rdata),
      .we_i   (sent_out_we),
      .waddr_i(sent_out_waddr),
      .wdata_i(sent_out_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_vld_q <= 1'b0;
      m1_abs_q <= 1'b0;
      m1_ctr_q <= RCTR_REQ;
      m1_out_q <= '0;
      m1_cls_q <= '0;
      m1_voq_q <= '0;
    end else if (!ph) begin
      m1_vld_q <= msg_re_o;
      m1_abs_q <= m0_abs_q;
      m1_ctr_q <= m0_ctr;
      m1_out_q <= OI_W'({m0_om_q, m0_d});
      m1_cls_q <= m0_voq_ctr ? m0_cls : '0;
      m1_voq_q <= VI_W'({m0_om_q, m0_d, m0_cls});
    end
  end

  // Write back the value sent in phase 1
  always_comb begin
    sent_voq_we    = 1'b0;
    sent_voq_waddr = {m1_ctr_q == RCTR_RET, m1_voq_q};
    sent_voq_wdata = msg_val_i;
    sent_out_we    = 1'b0;
    sent_out_waddr = {m1_ctr_q == RCTR_IRET, m1_out_q};
    sent_out_wdata = msg_val_i;
    if (init_i) begin
      sent_voq_we    = 1'b1;
      sent_voq_waddr = init_idx_i;
      sent_voq_wdata = '0;
      sent_out_we    = 1'b1;
      sent_out_waddr = init_idx_i[OI_W:0];
      sent_out_wdata = '0;
    end else if (ph && m1_vld_q) begin
      sent_voq_we = m1_ctr_q == RCTR_REQ || m1_ctr_q == RCTR_RET;
      sent_out_we = !sent_voq_we;
    end
  end

  // Build and encode the message
  assign sent = (m1_ctr_q == RCTR_REQ || m1_ctr_q == RCTR_RET) ? sent_voq_rdata : sent_out_rdata;

  always_comb begin
    body     = '0;
    body.vld = 1'b1;
    body.abs = m1_abs_q;
    body.ctr = m1_ctr_q;
    body.src = port_idx_i;
    body.out = PORT_W'(m1_out_q);
    body.cls = m1_cls_q;
    body.val = m1_abs_q ? msg_val_i : msg_val_i - sent;
  end

  msf_secded_enc #(
      .DATA_W(REQ_BODY_W)
  ) u_req_enc (
      .data_i(body),
      .cw_o  (msg)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (ph) begin
      req_q <= m1_vld_q ? msg : '0;
    end
  end

  assign req_o = req_q;

  // Track pending counters, a read of the same cycle clears
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_req_q  <= '0;
      pend_ret_q  <= '0;
      pend_iuse_q <= '0;
      pend_iret_q <= '0;
    end else if (init_i) begin
      pend_req_q  <= '0;
      pend_ret_q  <= '0;
      pend_iuse_q <= '0;
      pend_iret_q <= '0;
    end else begin
      if (chg_req_i) begin
        pend_req_q[chg_req_voq_i] <= 1'b1;
      end
      if (chg_ret_i) begin
        pend_ret_q[chg_ret_voq_i] <= 1'b1;
      end
      if (chg_iuse_i) begin
        pend_iuse_q[chg_iuse_out_i] <= 1'b1;
      end
      if (chg_iret_i) begin
        pend_iret_q[chg_iret_out_i] <= 1'b1;
      end
      if (msg_re_o) begin
        unique case (m0_ctr)
          RCTR_REQ:  pend_req_q[msg_idx_o] <= 1'b0;
          RCTR_RET:  pend_ret_q[msg_idx_o] <= 1'b0;
          RCTR_IUSE: pend_iuse_q[msg_idx_o[OI_W-1:0]] <= 1'b0;
          default:   pend_iret_q[msg_idx_o[OI_W-1:0]] <= 1'b0;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  a_read_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_re_o |-> !tb_i.ph)
  else $error("msf_isched_req: counter read outside phase 0");

  a_iuse_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ph && !init_i && !sel_abs && iuse_any[sel_om] |-> 32'(sel_idx) >= 8 * N
                                                       && 32'(sel_idx) < 9 * N)
  else $error("msf_isched_req: counter picked ahead of a pending idle use");

  a_idle_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_o.b.vld |-> req_o == '0)
  else $error("msf_isched_req: idle lane message not all zero");
`endif

endmodule
