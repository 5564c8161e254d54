// Probe binds

bind msf_alloc_port msf_alloc_probe #(
    .CFG(CFG)
) u_alloc_probe (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .ph_i      (ph_i),
    .cnt_i     (cnt_i),
    .ready_i   (ready),
    .feasible_i(feasible),
    .room_i    (room),
    .occ_i     (occ_i),
    .win_i     (win),
    .cls_i     (cls),
    .vld_i     (vld)
);

bind msf_voq_mgr msf_ingress_probe #(
    .CELLS(CELLS),
    .CNT_W($bits(free_cnt_q))
) u_ingress_probe (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ph_i       (tb_i.ph),
    .thr_drop_i (ev_d.thr_drop),
    .full_drop_i(ev_d.full_drop),
    .free_cnt_i (free_cnt_q)
);

bind msf_ingress_sched msf_sched_probe #(
    .CFG(CFG)
) u_sched_probe (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .tb_i      (tb_i),
    .port_idx_i(port_idx_i),
    .enq_i     (enq_i),
    .launch_i  (launch_o),
    .credited_i(u_elig.u_hold.has_i),
    .released_i(u_elig.u_hold.free_q)
);

bind msf_om msf_om_probe #(
    .LANES(LANES)
) u_om_probe (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .in_i  (in_i)
);

bind msf_egress msf_egress_probe u_egress_probe (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .port_idx_i(port_idx_i),
    .tvalid_i  (m_axis_tvalid_o),
    .tready_i  (m_axis_tready_i),
    .tlast_i   (m_axis_tlast_o)
);

bind msf_credit_sched msf_credit_probe #(
    .CFG     (CFG),
    .OUT_W   (OutW),
    .BUDGET_W(BudgetW)
) u_credit_probe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .om_idx_i     (om_idx_i),
    .cap_i        (cap),
    .outstanding_i(outstanding),
    .budget_i     (out_budget)
);

bind msf_credit_out msf_share_probe #(
    .CFG  (CFG),
    .OUT_W(OUT_W)
) u_share_probe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ph_i         (ph_i),
    .cap_i        (cap_i),
    .share_i      (share_i),
    .count_i      (share_q),
    .under_i      (under_q),
    .hold_i       (hold_q),
    .outstanding_i(outstanding_q),
    .grant_i      (grant_o),
    .grant_src_i  (grant_src_o),
    .grant_cls_i  (grant_cls_o),
    .fair_i       (cls_fair_q),
    .debt_i       (debt_q),
    .token_i      (token_q),
    .pick_any_i   (pick_any),
    .room_i       (room),
    .level_i      (32'(pace_i.level))
);

bind msf_fabric_cell msf_perf_report #(
    .CFG(CFG)
) u_perf_report (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .tb_i  (tb)
);
