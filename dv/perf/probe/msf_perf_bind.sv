// Probe binds

bind msf_alloc_port msf_alloc_probe #(
    .CFG(CFG)
) u_alloc_probe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ph_i         (ph_i),
    .cnt_i        (cnt_q),
    .occ_i        (occ_i),
    .win_i        (win),
    .vld_i        (vld),
    .recent_vld_i ({recent_q[1].vld, recent_q[0].vld}),
    .recent_om_i  ({recent_q[1].om, recent_q[0].om}),
    .recent_cls_i ({recent_q[1].cls, recent_q[0].cls}),
    .recent_held_i({recent_q[1].held, recent_q[0].held})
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

bind msf_fabric_cell msf_perf_report u_perf_report (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
