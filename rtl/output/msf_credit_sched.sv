// Credit scheduler of one output module

module msf_credit_sched
  import msf_pkg::*;
#(
    parameter cfg_t CFG             = CFG_64,
    parameter type  req_msg_t       = msf_pkg::req_msg_t,
    parameter type  crd_msg_t       = msf_pkg::crd_msg_t,
    parameter type  om_out_status_t = msf_pkg::om_out_status_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic           [MOD_W-1:0] om_idx_i,
    input  tb_t                        tb_i,
    input  cfg_regs_t                  cfg_i,
    input  req_msg_t       [CFG.n-1:0] req_i,
    output crd_msg_t       [CFG.n-1:0] crd_o,
    input  om_out_status_t [CFG.n-1:0] status_i,
    output logic           [      3:0] plane_err_o
);

  localparam int unsigned N = CFG.n;
  localparam int unsigned K = CFG.k;
  localparam int unsigned P = N * K;
  localparam int unsigned SRC_W = $clog2(P);
  localparam int unsigned N_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned BudgetW = 4;
  localparam int unsigned ErrW = $clog2(N + 1);

  // Decoded request lanes
  req_body_t [   N-1:0]                                        body;
  logic      [   N-1:0]                                        ecc_corr;
  logic      [   N-1:0]                                        ecc_uncorr;
  logic      [   N-1:0]                                        lane_ok;
  logic      [   N-1:0]                                        lane_err;
  logic      [   N-1:0][    N_W-1:0]                           lane_bank;
  logic      [   N-1:0][      N-1:0]                           bank_hit;
  logic      [   N-1:0]                                        bank_clash;
  logic      [ErrW-1:0]                                        dec_err;
  logic      [ErrW-1:0]                                        dec_err_q;
  logic      [ErrW-1:0]                                        dec_err_prev_q;
  logic      [     3:0]                                        plane_err_q;
  logic      [ErrW-1:0]                                        range_count;

  // Messages per lane of sources
  logic      [   N-1:0]                                        msg_vld_q;
  req_body_t [   N-1:0]                                        msg_q;

  // Lane to output wiring
  logic      [   N-1:0][        1:0]                           lane_up_vld;
  logic      [   N-1:0][        1:0][  SUB_W-1:0]              lane_up_out;
  logic      [   N-1:0][        1:0][  CLS_W-1:0]              lane_up_cls;
  logic      [   N-1:0][        1:0][  MOD_W-1:0]              lane_up_im;
  logic      [   N-1:0][        1:0][BudgetW-1:0]              lane_up_delta;
  logic      [ 2*N-1:0]                                        up_vld;
  logic      [ 2*N-1:0][  SUB_W-1:0]                           up_out;
  logic      [ 2*N-1:0][  CLS_W-1:0]                           up_cls;
  logic      [ 2*N-1:0][  MOD_W-1:0]                           up_im;
  logic      [ 2*N-1:0][BudgetW-1:0]                           up_delta;
  logic      [   N-1:0]                                        ret_vld;
  logic      [   N-1:0][  SUB_W-1:0]                           ret_out;
  logic      [   N-1:0][  CTR_W-1:0]                           ret_amount;
  logic      [   N-1:0]                                        idle_vld;
  logic      [   N-1:0][  SUB_W-1:0]                           idle_out;
  logic      [   N-1:0][  MOD_W-1:0]                           idle_im;
  logic      [   N-1:0]                                        idle_hold;
  logic      [   N-1:0]                                        range_err;
  logic      [   N-1:0]                                        lane_busy;

  // Output to lane wiring
  logic      [   N-1:0][NUM_CLS-1:0][      P-1:0][BudgetW-1:0] out_budget;
  logic      [   N-1:0][      P-1:0]                           out_park_pend;
  logic      [   N-1:0]                                        grant_vld;
  logic      [   N-1:0][  CLS_W-1:0]                           grant_cls;
  logic      [   N-1:0][  SRC_W-1:0]                           grant_src;
  logic      [   N-1:0]                                        park_vld;
  logic      [   N-1:0][  SRC_W-1:0]                           park_src;
  logic      [   N-1:0]                                        starved;
  logic      [   N-1:0][        8:0]                           outstanding;

  logic      [     7:0]                                        cap;
  logic                                                        run;
  cfg_regs_t                                                   cfg_unused;

  // Check each lane
  for (genvar r = 0; r < N; r++) begin : g_dec
    msf_secded_dec #(
        .DATA_W(REQ_BODY_W)
    ) u_dec (
        .cw_i    (req_i[r]),
        .data_o  (body[r]),
        .corr_o  (ecc_corr[r]),
        .uncorr_o(ecc_uncorr[r])
    );

    logic per_output;
    assign per_output = body[r].ctr == RCTR_IUSE || body[r].ctr == RCTR_IRET;
    assign lane_bank[r] = N_W'(body[r].src);
    assign lane_ok[r] = !ecc_corr[r] && !ecc_uncorr[r] && body[r].vld
                     && (body[r].out >> N_W) == PORT_W'(om_idx_i) && 32'(body[r].src) < P
                     && !(per_output && body[r].cls != '0);
    assign lane_err[r] = ecc_corr[r] || ecc_uncorr[r] || (body[r].vld && !lane_ok[r])
                      || (lane_ok[r] && bank_clash[lane_bank[r]]);
  end

  // Route each message to the lane of its source
  // The sources of one slot sit on different lanes, so two messages for one
  // lane mean a corrupted source field and both are dropped.
  always_comb begin
    for (int s = 0; s < N; s++) begin
      for (int r = 0; r < N; r++) begin
        bank_hit[s][r] = lane_ok[r] && 32'(lane_bank[r]) == s;
      end
      bank_clash[s] = (bank_hit[s] & (bank_hit[s] - 1'b1)) != '0;
    end
  end

  always_comb begin
    dec_err = '0;
    for (int r = 0; r < N; r++) begin
      dec_err = dec_err + ErrW'(lane_err[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_vld_q      <= '0;
      msg_q          <= '0;
      dec_err_q      <= '0;
      dec_err_prev_q <= '0;
    end else if (!tb_i.ph) begin
      dec_err_q      <= dec_err;
      dec_err_prev_q <= dec_err_q;
      for (int s = 0; s < N; s++) begin
        msg_vld_q[s] <= (bank_hit[s] != '0) && !bank_clash[s];
        for (int r = 0; r < N; r++) begin
          if (bank_hit[s][r]) begin
            msg_q[s] <= body[r];
          end
        end
      end
    end
  end

  always_comb begin
    range_count = '0;
    for (int s = 0; s < N; s++) begin
      range_count = range_count + ErrW'(range_err[s]);
    end
  end

  // Count plane errors once per slot
  // Range errors of a slot's messages come one slot after their code errors,
  // so the code errors wait a slot to be counted with them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plane_err_q <= '0;
    end else if (tb_i.ph) begin
      plane_err_q <= 4'(dec_err_prev_q) + 4'(range_count);
    end else begin
      plane_err_q <= '0;
    end
  end

  assign plane_err_o = plane_err_q;

  // Source lanes
  for (genvar s = 0; s < N; s++) begin : g_lane
    logic [K-1:0][N-1:0][NUM_CLS-1:0][BudgetW-1:0] lane_budget;
    logic [K-1:0][N-1:0]                           lane_park_pend;

    always_comb begin
      for (int im = 0; im < K; im++) begin
        for (int d = 0; d < N; d++) begin
          lane_park_pend[im][d] = out_park_pend[d][im*N+s];
          for (int c = 0; c < NUM_CLS; c++) begin
            lane_budget[im][d][c] = out_budget[d][c][im*N+s];
          end
        end
      end
    end

    msf_credit_lane #(
        .CFG      (CFG),
        .crd_msg_t(crd_msg_t),
        .S_IDX    (s),
        .BUDGET_W (BudgetW)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .om_idx_i         (om_idx_i),
        .tb_i             (tb_i),
        .resync_interval_i(cfg_i.resync_interval),
        .msg_vld_i        (msg_vld_q[s]),
        .msg_abs_i        (msg_q[s].abs),
        .msg_ctr_i        (msg_q[s].ctr),
        .msg_im_i         (MOD_W'(msg_q[s].src >> N_W)),
        .msg_out_i        (SUB_W'(msg_q[s].out[N_W-1:0])),
        .msg_cls_i        (msg_q[s].cls),
        .msg_val_i        (msg_q[s].val),
        .budget_i         (lane_budget),
        .park_pend_i      (lane_park_pend),
        .grant_vld_i      (grant_vld),
        .grant_cls_i      (grant_cls),
        .grant_src_i      (grant_src),
        .park_vld_i       (park_vld),
        .park_src_i       (park_src),
        .starved_i        (starved),
        .outstanding_i    (outstanding),
        .up_vld_o         (lane_up_vld[s]),
        .up_out_o         (lane_up_out[s]),
        .up_cls_o         (lane_up_cls[s]),
        .up_im_o          (lane_up_im[s]),
        .up_delta_o       (lane_up_delta[s]),
        .ret_vld_o        (ret_vld[s]),
        .ret_out_o        (ret_out[s]),
        .ret_amount_o     (ret_amount[s]),
        .idle_vld_o       (idle_vld[s]),
        .idle_out_o       (idle_out[s]),
        .idle_im_o        (idle_im[s]),
        .idle_hold_o      (idle_hold[s]),
        .range_err_o      (range_err[s]),
        .busy_o           (lane_busy[s]),
        .crd_o            (crd_o[s])
    );

    for (genvar up = 0; up < 2; up++) begin : g_up
      assign up_vld[up*N+s] = lane_up_vld[s][up];
      assign up_out[up*N+s] = lane_up_out[s][up];
      assign up_cls[up*N+s] = lane_up_cls[s][up];
      assign up_im[up*N+s] = lane_up_im[s][up];
      assign up_delta[up*N+s] = lane_up_delta[s][up];
    end
  end

  // Registers for other units pass by
  assign cfg_unused = cfg_i;

  // Outputs
  assign cap = (32'(cfg_i.credit_cap) > CFG.credit_cap_max) ? 8'(CFG.credit_cap_max)
             : cfg_i.credit_cap;
  assign run = lane_busy == '0;

  for (genvar d = 0; d < N; d++) begin : g_out
    msf_credit_out #(
        .CFG     (CFG),
        .BUDGET_W(BudgetW),
        .D_IDX   (d)
    ) u_out (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ph_i         (tb_i.ph),
        .run_i        (run),
        .cap_i        (cap),
        .idle_limit_i (cfg_i.idle_limit),
        .weight_i     (cfg_i.credit_weight),
        .park_en_i    (cfg_i.port_en_in[P-1:0] & {P{cfg_i.fabric_en}}),
        .freed_i      (status_i[d].freed),
        .stop_i       (status_i[d].stop),
        .up_vld_i     (up_vld),
        .up_out_i     (up_out),
        .up_cls_i     (up_cls),
        .up_im_i      (up_im),
        .up_delta_i   (up_delta),
        .ret_vld_i    (ret_vld),
        .ret_out_i    (ret_out),
        .ret_amount_i (ret_amount),
        .idle_vld_i   (idle_vld),
        .idle_out_i   (idle_out),
        .idle_im_i    (idle_im),
        .idle_hold_i  (idle_hold),
        .budget_o     (out_budget[d]),
        .park_pend_o  (out_park_pend[d]),
        .grant_o      (grant_vld[d]),
        .grant_cls_o  (grant_cls[d]),
        .grant_src_o  (grant_src[d]),
        .park_o       (park_vld[d]),
        .park_src_o   (park_src[d]),
        .starved_o    (starved[d]),
        .outstanding_o(outstanding[d])
    );
  end

`ifndef SYNTHESIS
  initial begin
    if ((N & (N - 1)) != 0 || (K & (K - 1)) != 0) begin
      $fatal(1, "msf_credit_sched: n and k must be powers of two");
    end
  end

  for (genvar d = 0; d < N; d++) begin : g_chk
    a_outstanding_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(outstanding[d]) <= CFG.credit_cap_max)
    else $error("%m: output %0d above the cap", d);

    a_one_credit_per_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_vld[d] || park_vld[d]) |-> tb_i.ph && !(grant_vld[d] && park_vld[d]))
    else $error("%m: two credits for output %0d", d);
  end

  a_plane_err_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tb_i.ph |-> plane_err_o == '0)
  else $error("%m: plane errors outside phase 0");
`endif

endmodule
