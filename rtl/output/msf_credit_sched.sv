// Credit scheduler of one output module

module msf_credit_sched
  import msf_pkg::*;
#(
    parameter cfg_t CFG             = CFG_64,
    parameter type  req_word_t      = msf_pkg::req_word_t,
    parameter type  crd_word_t      = msf_pkg::crd_word_t,
    parameter type  om_out_status_t = msf_pkg::om_out_status_t,
    parameter type  eg_pace_t       = msf_pkg::eg_pace_t
) (
    input  logic                       clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic           [MOD_W-1:0] om_idx_i,
    input  tb_t                        tb_i,
    input  cfg_regs_t                  cfg_i,
    input  logic           [SHARE_W-1:0] share_i,
    input  req_word_t      [CFG.n-1:0] req_i,
    output crd_word_t      [CFG.n-1:0] crd_o,
    input  om_out_status_t [CFG.n-1:0] status_i,
    input  eg_pace_t       [CFG.n-1:0] pace_i,
    output logic           [      3:0] plane_err_o,
    output logic           [      3:0] plane_corr_o
);

  localparam int unsigned N = CFG.n;
  localparam int unsigned K = CFG.k;
  localparam int unsigned P = N * K;
  localparam int unsigned SRC_W = $clog2(P);
  localparam int unsigned N_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned K_W = (K > 1) ? $clog2(K) : 1;
  localparam int unsigned BudgetW = 4;
  localparam int unsigned OutW = 9;
  localparam int unsigned ErrW = 6;
  localparam int unsigned ReqIncW = 2 * $bits(req_inc_t);
  localparam int unsigned ReqAbsW = $bits(req_abs_t);
  localparam int unsigned ReqGroups = RGRP_NUM - 1;
  localparam int unsigned CrdGroups = CGRP_NUM - 1;
  localparam int unsigned EntryW = $clog2(CrdGroups * (N > ABS_VALS ? 2 : 1));
  localparam int unsigned GrpW = $clog2(CrdGroups);
  localparam logic [PLANE_WORD_W-1:0] ChkMask = PLANE_WORD_W'({PLANE_CHK_W{1'b1}});

  // Apply the two fields of a word in two cycles where k allows it
  // At k = 2 a port's row is read again two slots after its word arrives,
  // which leaves one cycle per word.
  localparam bit ApplySplit = K >= 4;

  // Decoded request lanes
  req_wbody_t [   N-1:0]                                        body;
  logic       [   N-1:0]                                        ecc_corr;
  logic       [   N-1:0]                                        ecc_uncorr;
  logic       [   N-1:0]                                        lane_ok;
  logic       [   N-1:0]                                        lane_err;
  logic       [   N-1:0][    N_W-1:0]                           lane_port;
  logic       [   N-1:0][      N-1:0]                           port_hit;
  logic       [   N-1:0]                                        port_clash;
  logic       [ K_W-1:0]                                        in_im;
  logic       [   N-1:0]                                        lane_ok_q;
  logic       [   N-1:0][    N_W-1:0]                           lane_port_q;
  logic       [   N-1:0]                                        lane_abs_q;
  logic       [   N-1:0][ReqIncW-1:0]                           lane_pl_q;
  logic       [   N-1:0]                                        lane_corr_q;
  logic       [   N-1:0]                                        word_vld;
  logic       [   N-1:0]                                        word_abs;
  logic       [   N-1:0][ReqIncW-1:0]                           word_pl;
  logic       [   N-1:0]                                        lane_busy;

  // Error counts
  logic       [ErrW-1:0]                                        dec_err;
  logic       [ErrW-1:0]                                        dec_err_q;
  logic       [ErrW-1:0]                                        dec_corr;
  logic       [ErrW-1:0]                                        range_count;
  logic       [ErrW-1:0]                                        err_total;
  logic       [ErrW-1:0]                                        err_carry_q;
  logic                                                         count_en_q;
  logic       [     3:0]                                        plane_err_q;
  logic       [     3:0]                                        plane_corr_q;
  logic       [   N-1:0]                                        range_err;

  // Frames with an absolute word 1
  logic       [     7:0]                                        frame_q;
  logic       [     7:0]                                        frame_next;
  logic                                                         abs_frame_q;

  // Lane and output wiring
  logic       [   N-1:0][NUM_CLS-1:0][      P-1:0][BudgetW-1:0] out_budget;
  logic       [   N-1:0][      P-1:0]                           out_park_pend;
  logic       [   N-1:0][      P-1:0]                           out_hold;
  logic       [   N-1:0]                                        grant_vld;
  logic       [   N-1:0][  CLS_W-1:0]                           grant_cls;
  logic       [   N-1:0][  SRC_W-1:0]                           grant_src;
  logic       [   N-1:0]                                        park_vld;
  logic       [   N-1:0][  SRC_W-1:0]                           park_src;
  logic       [   N-1:0]                                        starved;
  logic       [   N-1:0][   OutW-1:0]                           outstanding;
  logic       [   N-1:0]                                        fold_vld;
  logic       [   N-1:0][  MOD_W-1:0]                           fold_im;
  logic       [   N-1:0]                                        topup_vld;
  logic       [   N-1:0][  MOD_W-1:0]                           topup_im;
  logic       [   N-1:0][      N-1:0][NUM_CLS-1:0][BudgetW-1:0] topup;
  logic       [   N-1:0][  MOD_W-1:0]                           hold_im;
  logic       [   N-1:0][      N-1:0]                           hold_clr;
  logic       [   N-1:0][      N-1:0][   OutW-1:0]              ret;

  logic       [     7:0]                                        cap;
  logic                                                         run;
  cfg_regs_t                                                    cfg_unused;

  // Expect the ports of IM (j - Y + LANE_LAT) mod k in slot Y
  assign in_im = om_idx_i[K_W-1:0] - tb_i.slot[K_W-1:0] + K_W'(LANE_LAT);

  // Check each lane
  for (genvar r = 0; r < N; r++) begin : g_dec
    logic [PLANE_BODY_W-1:0] data;
    logic                    format_ok;

    msf_secded_dec #(
        .DATA_W(PLANE_BODY_W)
    ) u_dec (
        .cw_i    (req_i[r] ^ ChkMask),
        .data_o  (data),
        .corr_o  (ecc_corr[r]),
        .uncorr_o(ecc_uncorr[r])
    );

    assign body[r] = req_wbody_t'(data);

    // Reserved codes, group 0 with deltas, outputs past n and unused bits
    always_comb begin
      req_inc_t              inc_a;
      req_inc_t              inc_b;
      logic     [RGRP_W-1:0] abs_grp;
      logic                  abs_half;
      inc_a     = body[r].payload[$bits(req_inc_t)-1:0];
      inc_b     = body[r].payload[ReqIncW-1:$bits(req_inc_t)];
      abs_grp   = body[r].payload[ReqAbsW-1-:RGRP_W];
      abs_half  = body[r].payload[ReqAbsW-RGRP_W-1];
      format_ok = 1'b1;
      if (body[r].abs) begin
        if (abs_grp == RGRP_NONE || 32'(abs_grp) >= RGRP_NUM
            || body[r].payload[REQ_PAYLOAD_W-1:ReqAbsW] != '0
            || (N <= ABS_VALS && abs_half)) begin
          format_ok = 1'b0;
        end
      end else begin
        if (32'(inc_a.grp) >= RGRP_NUM || 32'(inc_b.grp) >= RGRP_NUM
            || body[r].payload[REQ_PAYLOAD_W-1:ReqIncW] != '0
            || (inc_a.grp == RGRP_NONE && inc_a.delta != '0)
            || (inc_b.grp == RGRP_NONE && inc_b.delta != '0)) begin
          format_ok = 1'b0;
        end
        for (int d = N; d < MAX_N; d++) begin
          if (inc_a.delta[d] != '0 || inc_b.delta[d] != '0) begin
            format_ok = 1'b0;
          end
        end
      end
    end

    // The port restart is not built, so every good word carries epoch 0
    assign lane_port[r] = N_W'(body[r].src);
    assign lane_ok[r] = !ecc_uncorr[r] && format_ok && body[r].state != 2'd3
                     && !body[r].epoch && 32'(body[r].src) < P
                     && K_W'(32'(body[r].src) / N) == in_im;
  end

  // Register the checked lanes
  // The routing to the port lanes follows the register, because the source
  // field is only known after the correction and the check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_ok_q   <= '0;
      lane_port_q <= '0;
      lane_abs_q  <= '0;
      lane_pl_q   <= '0;
      lane_corr_q <= '0;
    end else begin
      lane_ok_q   <= lane_ok;
      lane_port_q <= lane_port;
      lane_corr_q <= ecc_corr;
      for (int r = 0; r < N; r++) begin
        lane_abs_q[r] <= body[r].abs;
        lane_pl_q[r]  <= body[r].payload[ReqIncW-1:0];
      end
    end
  end

  // Route each word to the lane of its port
  // The ports of one IM take distinct lanes, so two words for one lane mean
  // a corrupted source field and both are discarded.
  always_comb begin
    for (int s = 0; s < N; s++) begin
      for (int r = 0; r < N; r++) begin
        port_hit[s][r] = lane_ok_q[r] && 32'(lane_port_q[r]) == s;
      end
      port_clash[s] = (port_hit[s] & (port_hit[s] - 1'b1)) != '0;
    end
    for (int r = 0; r < N; r++) begin
      lane_err[r] = !lane_ok_q[r] || port_clash[lane_port_q[r]];
    end
  end

  always_comb begin
    for (int s = 0; s < N; s++) begin
      word_vld[s] = (port_hit[s] != '0) && !port_clash[s];
      word_abs[s] = 1'b0;
      word_pl[s]  = '0;
      for (int r = 0; r < N; r++) begin
        word_abs[s] |= port_hit[s][r] & lane_abs_q[r];
        word_pl[s] |= lane_pl_q[r] & {ReqIncW{port_hit[s][r]}};
      end
    end
  end

  // Wait for the lanes to settle after reset
  // The core's lane registers leave reset holding zero words, which are no
  // codewords, so code errors count only once the first words sent after
  // reset have replaced them.
  localparam int unsigned SettleCycles = 2 * (LANE_LAT + 1);
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  logic [SettleW-1:0] settle_q;
  logic               settled;

  assign settled = 32'(settle_q) == SettleCycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // Count discarded and corrected words
  // The counts take the registered lanes, so they are reported one cycle
  // after the routing. A cycle can carry n discarded words and n range errors
  // of earlier words, more than the count holds, so the excess goes to the
  // next cycle.
  always_comb begin
    dec_err     = '0;
    dec_corr    = '0;
    range_count = '0;
    for (int r = 0; r < N; r++) begin
      dec_err  = dec_err + ErrW'(lane_err[r]);
      dec_corr = dec_corr + ErrW'(lane_corr_q[r]);
    end
    for (int s = 0; s < N; s++) begin
      range_count = range_count + ErrW'(range_err[s]);
    end
    err_total = err_carry_q + dec_err_q + range_count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_en_q   <= 1'b0;
      dec_err_q    <= '0;
      err_carry_q  <= '0;
      plane_err_q  <= '0;
      plane_corr_q <= '0;
    end else begin
      count_en_q   <= run && settled;
      dec_err_q    <= count_en_q ? dec_err : '0;
      plane_corr_q <= count_en_q ? 4'(dec_corr) : '0;
      if (err_total > ErrW'(15)) begin
        plane_err_q <= 4'd15;
        err_carry_q <= err_total - ErrW'(15);
      end else begin
        plane_err_q <= 4'(err_total);
        err_carry_q <= '0;
      end
    end
  end

  assign plane_err_o = plane_err_q;
  assign plane_corr_o = plane_corr_q;

  // Count frames for the absolute words
  // The flag in slot Y belongs to the meeting of slot Y + 1, whose words are
  // built in slot Y.
  assign frame_next = (cfg_i.resync_interval <= 8'd1 || frame_q + 1'b1 >= cfg_i.resync_interval)
                    ? '0 : frame_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q     <= '0;
      abs_frame_q <= 1'b1;
    end else if (tb_i.ph && tb_i.slot[K_W-1:0] + K_W'(2) == '0) begin
      frame_q     <= frame_next;
      abs_frame_q <= frame_next == '0;
    end
  end

  // Port lanes
  for (genvar s = 0; s < N; s++) begin : g_lane
    logic [K-1:0][N-1:0][NUM_CLS-1:0][BudgetW-1:0] lane_budget;
    logic [K-1:0][N-1:0]                           lane_park_pend;
    logic [K-1:0][N-1:0]                           lane_hold;

    always_comb begin
      for (int im = 0; im < K; im++) begin
        for (int d = 0; d < N; d++) begin
          lane_park_pend[im][d] = out_park_pend[d][im*N+s];
          lane_hold[im][d]      = out_hold[d][im*N+s];
          for (int c = 0; c < NUM_CLS; c++) begin
            lane_budget[im][d][c] = out_budget[d][c][im*N+s];
          end
        end
      end
    end

    // Lane wiring
    logic       [ReqGroups-1:0][      N-1:0][  CTR_W-1:0] row;
    logic       [ReqGroups-1:0][      N-1:0][  CTR_W-1:0] row0;
    logic       [ReqGroups-1:0][      N-1:0][  CTR_W-1:0] row1;
    logic       [  NUM_CLS-1:0][      N-1:0][  CTR_W-1:0] allow0;
    logic       [  NUM_CLS-1:0][      N-1:0][  CTR_W-1:0] allow1;
    logic       [        N-1:0]                           hold_in;
    logic       [        N-1:0]                           hold0;
    logic       [        N-1:0][   OutW-1:0]              bound0;
    logic                                                 apply0_vld;
    logic                                                 apply1_vld;
    logic       [        N-1:0][   OutW-1:0]              ret0;
    logic       [        N-1:0][   OutW-1:0]              ret1;
    logic       [        N-1:0]                           hold_clr0;
    logic       [        N-1:0]                           hold_clr1;
    logic                                                 err0;
    logic                                                 err1;
    logic       [        N-1:0]                           hold1_unused;
    logic       [        N-1:0][   OutW-1:0]              bound1_unused;
    logic       [CrdGroups-1:0][      N-1:0][  CTR_W-1:0] snap_base;
    logic       [CrdGroups-1:0][      N-1:0][  CTR_W-1:0] snap_sent;
    logic       [        N-1:0][NUM_CLS-1:0][BudgetW-1:0] snap_budget;
    logic       [        N-1:0]                           snap_pend;
    logic       [   PORT_W-1:0]                           snap_dst;
    logic       [   EntryW-1:0]                           snap_entry;
    logic       [     GrpW-1:0]                           snap_ptr;
    crd_wbody_t                                           word0;
    crd_wbody_t                                           word1;
    logic       [CrdGroups-1:0][      N-1:0][  CTR_W-1:0] value;
    logic       [CrdGroups-1:0][      N-1:0][  CTR_W-1:0] sent;
    logic       [     GrpW-1:0]                           ptr;

    msf_credit_lane #(
        .CFG        (CFG),
        .crd_word_t (crd_word_t),
        .S_IDX      (s),
        .BUDGET_W   (BudgetW),
        .APPLY_SPLIT(ApplySplit)
    ) u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .om_idx_i     (om_idx_i),
        .tb_i         (tb_i),
        .abs_frame_i  (abs_frame_q),
        .budget_i     (lane_budget),
        .park_pend_i  (lane_park_pend),
        .hold_i       (lane_hold),
        .row_o        (row),
        .allow0_o     (allow0),
        .allow1_o     (allow1),
        .hold_o       (hold_in),
        .row1_vld_i   (apply1_vld),
        .row1_i       (row1),
        .ret0_i       (ret0),
        .ret1_i       (ret1),
        .hold_clr0_i  (hold_clr0),
        .hold_clr1_i  (hold_clr1),
        .err0_i       (err0),
        .err1_i       (err1),
        .snap_base_o  (snap_base),
        .snap_sent_o  (snap_sent),
        .snap_budget_o(snap_budget),
        .snap_pend_o  (snap_pend),
        .snap_dst_o   (snap_dst),
        .snap_entry_o (snap_entry),
        .snap_ptr_o   (snap_ptr),
        .word0_i      (word0),
        .word1_i      (word1),
        .value_i      (value),
        .sent_i       (sent),
        .ptr_i        (ptr),
        .fold_vld_o   (fold_vld[s]),
        .fold_im_o    (fold_im[s]),
        .topup_vld_o  (topup_vld[s]),
        .topup_im_o   (topup_im[s]),
        .topup_o      (topup[s]),
        .hold_im_o    (hold_im[s]),
        .hold_clr_o   (hold_clr[s]),
        .ret_o        (ret[s]),
        .range_err_o  (range_err[s]),
        .busy_o       (lane_busy[s]),
        .crd_o        (crd_o[s])
    );

    // Apply word 0 from phase 0 and word 1 on its result
    // Split, both words start in phase 0, word 1 a slot after word 0.
    // Otherwise word 1 takes phase 1 of the slot in which word 0 took phase 0.
    msf_credit_apply #(
        .N    (N),
        .SPLIT(ApplySplit)
    ) u_apply0 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .load_i    (tb_i.ph),
        .word_vld_i(word_vld[s] && !lane_busy[s]),
        .word_abs_i(word_abs[s]),
        .word_pl_i (word_pl[s]),
        .allow_i   (allow0),
        .row_ok_i  (!lane_busy[s]),
        .en_i      (!tb_i.ph),
        .vld_i     (1'b0),
        .ctr_i     (row),
        .hold_i    (hold_in),
        .bound_i   (outstanding),
        .vld_o     (apply0_vld),
        .ctr_o     (row0),
        .hold_o    (hold0),
        .bound_o   (bound0),
        .ret_o     (ret0),
        .hold_clr_o(hold_clr0),
        .err_o     (err0)
    );

    msf_credit_apply #(
        .N    (N),
        .SPLIT(ApplySplit)
    ) u_apply1 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .load_i    (!tb_i.ph),
        .word_vld_i(word_vld[s] && !lane_busy[s]),
        .word_abs_i(word_abs[s]),
        .word_pl_i (word_pl[s]),
        .allow_i   (allow1),
        .row_ok_i  (1'b1),
        .en_i      (ApplySplit ? !tb_i.ph : tb_i.ph),
        .vld_i     (apply0_vld),
        .ctr_i     (row0),
        .hold_i    (hold0),
        .bound_i   (bound0),
        .vld_o     (apply1_vld),
        .ctr_o     (row1),
        .hold_o    (hold1_unused),
        .bound_o   (bound1_unused),
        .ret_o     (ret1),
        .hold_clr_o(hold_clr1),
        .err_o     (err1)
    );

    // Build the credit words of the next meeting
    msf_credit_build #(
        .N       (N),
        .BUDGET_W(BudgetW)
    ) u_build (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .ph_i     (tb_i.ph),
        .base_i   (snap_base),
        .sent_i   (snap_sent),
        .budget_i (snap_budget),
        .pend_i   (snap_pend),
        .starved_i(starved),
        .dst_i    (snap_dst),
        .abs_i    (abs_frame_q),
        .entry_i  (snap_entry),
        .ptr_i    (snap_ptr),
        .word0_o  (word0),
        .word1_o  (word1),
        .value_o  (value),
        .sent_o   (sent),
        .ptr_o    (ptr)
    );
  end

  // Registers for other units pass by
  assign cfg_unused = cfg_i;

  // Outputs
  // Register the clamped cap
  // The clamp fans out to the issue logic of every output, which lies on
  // the path to the outstanding counts, so a new cap applies one cycle
  // after the write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap <= '0;
    end else begin
      cap <= (32'(cfg_i.credit_cap) > CFG.credit_cap_max) ? 8'(CFG.credit_cap_max)
          : cfg_i.credit_cap;
    end
  end

  assign run = lane_busy == '0;

  for (genvar d = 0; d < N; d++) begin : g_out
    logic [N-1:0][NUM_CLS-1:0][BudgetW-1:0] out_topup;
    logic [N-1:0]                           out_hold_clr;
    logic [N-1:0][   OutW-1:0]              out_ret;

    always_comb begin
      for (int s = 0; s < N; s++) begin
        out_topup[s]    = topup[s][d];
        out_hold_clr[s] = hold_clr[s][d];
        out_ret[s]      = ret[s][d];
      end
    end

    msf_credit_out #(
        .CFG     (CFG),
        .BUDGET_W(BudgetW),
        .pace_t  (eg_pace_t)
    ) u_out (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ph_i         (tb_i.ph),
        .run_i        (run),
        .cap_i        (cap),
        .idle_limit_i (cfg_i.idle_limit),
        .weight_i     (cfg_i.credit_weight),
        .share_i      (share_i),
        .park_en_i    (cfg_i.port_en_in[P-1:0] & {P{cfg_i.fabric_en}}),
        .freed_i      (status_i[d].freed),
        .stop_i       (status_i[d].stop),
        .pace_i       (pace_i[d]),
        .fold_vld_i   (fold_vld[0]),
        .fold_im_i    (fold_im[0]),
        .topup_vld_i  (topup_vld[0]),
        .topup_im_i   (topup_im[0]),
        .topup_i      (out_topup),
        .hold_im_i    (hold_im[0]),
        .hold_clr_i   (out_hold_clr),
        .ret_i        (out_ret),
        .budget_o     (out_budget[d]),
        .park_pend_o  (out_park_pend[d]),
        .hold_o       (out_hold[d]),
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

  for (genvar s = 1; s < N; s++) begin : g_lane_chk
    a_lanes_in_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      topup_vld[s] == topup_vld[0] && topup_im[s] == topup_im[0] && hold_im[s] == hold_im[0]
        && fold_vld[s] == fold_vld[0] && fold_im[s] == fold_im[0])
    else $error("%m: lane %0d out of step", s);
  end

  for (genvar d = 0; d < N; d++) begin : g_issue_chk
    a_grant_budget :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_vld[d] |-> out_budget[d][grant_cls[d]][grant_src[d]] != '0)
    else $error("%m: output %0d granted without a budget", d);

    a_park_enabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      park_vld[d] |-> cfg_i.port_en_in[PORT_W'(park_src[d])] && !out_hold[d][park_src[d]])
    else $error("%m: output %0d parked at a disabled port or a holder", d);
  end

  for (genvar r = 0; r < N; r++) begin : g_route_chk
    a_discarded_not_routed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_err[r] |-> !(word_vld[lane_port_q[r]] && port_hit[lane_port_q[r]][r]))
    else $error("%m: discarded lane %0d routed to its port", r);
  end

  a_err_carry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_carry_q <= ErrW'(N))
  else $error("%m: plane error carry grows");
`endif

endmodule
