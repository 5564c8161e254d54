// Cell-build fabric top

module msf_fabric_cell
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_64,
    localparam int unsigned P   = CFG.n * CFG.k,
    localparam int unsigned CP  = CFG.m * CFG.k
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [P-1:0]                  s_axis_tvalid_i,
    output logic [P-1:0]                  s_axis_tready_o,
    input  logic [P-1:0][BEAT_DATA_W-1:0] s_axis_tdata_i,
    input  logic [P-1:0][  S_TUSER_W-1:0] s_axis_tuser_i,
    input  logic [P-1:0]                  s_axis_tlast_i,
    output logic [P-1:0]                  m_axis_tvalid_o,
    input  logic [P-1:0]                  m_axis_tready_i,
    output logic [P-1:0][BEAT_DATA_W-1:0] m_axis_tdata_o,
    output logic [P-1:0][  M_TUSER_W-1:0] m_axis_tuser_o,
    output logic [P-1:0]                  m_axis_tlast_o,
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic [ 15:0]                  paddr_i,
    input  logic [ 31:0]                  pwdata_i,
    input  logic [  3:0]                  pstrb_i,
    input  logic [  2:0]                  pprot_i,
    output logic [ 31:0]                  prdata_o,
    output logic                          pready_o,
    output logic                          pslverr_o,
    output logic                          irq_o
);

  // Time base leaves, two per port, one per central point, two per OM and
  // one for the slot allocator
  localparam int unsigned TB_FANOUT = 8;
  localparam int unsigned TB_CP = 2 * P;
  localparam int unsigned TB_OM = TB_CP + CP;
  localparam int unsigned TB_ALLOC = TB_OM + 2 * CFG.k;
  localparam int unsigned TB_LEAVES = TB_ALLOC + 1;
  localparam int unsigned TB_GROUPS = (TB_LEAVES + TB_FANOUT - 1) / TB_FANOUT;

  logic                                                            rst_n;
  tb_t                                                             tb;
  tb_t            [ TB_GROUPS-1:0]                                 tb_group;
  tb_t            [ TB_LEAVES-1:0]                                 tb_leaf;
  cfg_regs_t                                                       cfg;
  logic           [   SHARE_W-1:0]                                 credit_share;

  link_t          [         P-1:0]                                 rx_cell;
  voq_evt_t       [         P-1:0]                                 enq;
  voq_evt_t       [         P-1:0]                                 deq_req;
  deq_rsp_t       [         P-1:0]                                 deq_rsp;
  cnt_rpt_t       [         P-1:0]                                 cnt_rpt;
  grant_t         [         P-1:0]                                 grant;
  link_t          [         P-1:0]                                 launch;
  req_word_t      [         P-1:0]                                 port_req;
  crd_word_t      [         P-1:0]                                 port_crd;
  in_ev_t         [         P-1:0]                                 rx_ev;
  in_ev_t         [         P-1:0]                                 voq_ev;
  in_ev_t         [         P-1:0]                                 sched_ev;
  in_ev_t         [         P-1:0]                                 in_ev;
  eg_ev_t         [         P-1:0]                                 eg_ev;

  link_t          [        CP-1:0]                                 cp_in;
  link_t          [        CP-1:0]                                 cp_out;
  cp_ev_t         [        CP-1:0]                                 cp_ev;
  logic           [        CP-1:0][     CFG.k-1:0][      5:0]      cp_occ;
  logic           [        CP-1:0][SLOT_W_MAX-1:0]                 cp_occ_slot;

  link_t          [     CFG.k-1:0][     CFG.m-1:0]                 om_in;
  link_t          [     CFG.k-1:0][     CFG.n-1:0]                 om_eg;
  logic           [     CFG.k-1:0][     CFG.n-1:0]                 eg_rdy;
  eg_pace_t       [     CFG.k-1:0][     CFG.n-1:0]                 eg_pace;
  om_out_status_t [     CFG.k-1:0][     CFG.n-1:0]                 om_status;
  om_ev_t         [     CFG.k-1:0]                                 om_unit_ev;
  om_ev_t         [     CFG.k-1:0]                                 om_ev;
  logic           [     CFG.k-1:0][           3:0]                 crd_plane_err;
  logic           [     CFG.k-1:0][           3:0]                 crd_plane_corr_unused;
  req_word_t      [     CFG.k-1:0][     CFG.n-1:0]                 om_req;
  crd_word_t      [     CFG.k-1:0][     CFG.n-1:0]                 om_crd;

  logic           [     CFG.m-1:0][     CFG.k-1:0][CFG.k-1:0][5:0] alloc_occ;
  logic           [SLOT_W_MAX-1:0]                                 alloc_occ_slot;

  logic                                                            stat_rd;
  logic           [          10:0]                                 stat_addr;
  logic                                                            stat_vld;
  logic           [          31:0]                                 stat_data;

  // Reset synchronizer
  msf_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Time base tree
  msf_time_tree #(
      .CFG(CFG)
  ) u_time_tree (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .tb_i  (tb),
      .tb_o  (tb_group)
  );

  // Registers and statistics
  msf_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .prdata_o   (prdata_o),
      .pready_o   (pready_o),
      .pslverr_o  (pslverr_o),
      .irq_o      (irq_o),
      .cfg_o      (cfg),
      .share_o    (credit_share),
      .stat_rd_o  (stat_rd),
      .stat_addr_o(stat_addr),
      .stat_vld_i (stat_vld),
      .stat_data_i(stat_data),
      .in_ev_i    (in_ev),
      .eg_ev_i    (eg_ev),
      .cp_ev_i    (cp_ev),
      .om_ev_i    (om_ev)
  );

  msf_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .in_ev_i  (in_ev),
      .eg_ev_i  (eg_ev),
      .cp_ev_i  (cp_ev),
      .om_ev_i  (om_ev),
      .rd_i     (stat_rd),
      .rd_addr_i(stat_addr),
      .rd_vld_o (stat_vld),
      .rd_data_o(stat_data)
  );

  // Clos core
  msf_clos_core #(
      .CFG(CFG)
  ) u_clos_core (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .tb_o    (tb),
      .launch_i(launch),
      .cp_in_o (cp_in),
      .cp_out_i(cp_out),
      .om_in_o (om_in),
      .req_i   (port_req),
      .om_req_o(om_req),
      .om_crd_i(om_crd),
      .crd_o   (port_crd)
  );

  // Slot allocator
  msf_time_base u_alloc_time_base (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .tb_i  (tb_group[TB_ALLOC/TB_FANOUT]),
      .tb_o  (tb_leaf[TB_ALLOC])
  );

  msf_slot_alloc #(
      .CFG(CFG)
  ) u_slot_alloc (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .tb_i      (tb_leaf[TB_ALLOC]),
      .weight_i  (cfg.alloc_weight),
      .cnt_i     (cnt_rpt),
      .grant_o   (grant),
      .occ_o     (alloc_occ),
      .occ_slot_o(alloc_occ_slot)
  );

  // Allocator and VOMQ bank occupancy cross-check
  msf_occ_check #(
      .CFG(CFG)
  ) u_occ_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .alloc_occ_i     (alloc_occ),
      .alloc_occ_slot_i(alloc_occ_slot),
      .cp_occ_i        (cp_occ),
      .cp_occ_slot_i   (cp_occ_slot)
  );

  // Ingress and egress ports
  for (genvar port = 0; port < P; port++) begin : g_port
    msf_ingress_rx #(
        .CFG(CFG)
    ) u_rx (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .port_idx_i     (PORT_W'(port)),
        .port_en_i      (cfg.fabric_en & cfg.port_en_in[port]),
        .out_en_i       (cfg.port_en_out),
        .s_axis_tvalid_i(s_axis_tvalid_i[port]),
        .s_axis_tready_o(s_axis_tready_o[port]),
        .s_axis_tdata_i (s_axis_tdata_i[port]),
        .s_axis_tuser_i (s_axis_tuser_i[port]),
        .s_axis_tlast_i (s_axis_tlast_i[port]),
        .cell_o         (rx_cell[port]),
        .ev_o           (rx_ev[port])
    );

    msf_time_base u_voq_time_base (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .tb_i  (tb_group[(2*port)/TB_FANOUT]),
        .tb_o  (tb_leaf[2*port])
    );

    msf_voq_mgr #(
        .CFG(CFG)
    ) u_voq_mgr (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .port_idx_i    (PORT_W'(port)),
        .tb_i          (tb_leaf[2*port]),
        .thresh_shift_i(cfg.thresh_shift),
        .cell_i        (rx_cell[port]),
        .enq_o         (enq[port]),
        .deq_i         (deq_req[port]),
        .deq_o         (deq_rsp[port]),
        .ev_o          (voq_ev[port])
    );

    msf_time_base u_sched_time_base (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .tb_i  (tb_group[(2*port+1)/TB_FANOUT]),
        .tb_o  (tb_leaf[2*port+1])
    );

    msf_ingress_sched #(
        .CFG(CFG)
    ) u_sched (
        .clk_i     (clk_i),
        .rst_ni    (rst_n),
        .port_idx_i(PORT_W'(port)),
        .tb_i      (tb_leaf[2*port+1]),
        .cfg_i     (cfg),
        .enq_i     (enq[port]),
        .deq_o     (deq_req[port]),
        .deq_i     (deq_rsp[port]),
        .cnt_o     (cnt_rpt[port]),
        .grant_i   (grant[port]),
        .launch_o  (launch[port]),
        .req_o     (port_req[port]),
        .crd_i     (port_crd[port]),
        .ev_o      (sched_ev[port])
    );

    assign in_ev[port] = rx_ev[port] | voq_ev[port] | sched_ev[port];

    msf_egress #(
        .CFG(CFG)
    ) u_egress (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .port_idx_i     (PORT_W'(port)),
        .port_en_i      (cfg.fabric_en & cfg.port_en_out[port]),
        .om_i           (om_eg[port/CFG.n][port%CFG.n]),
        .rdy_o          (eg_rdy[port/CFG.n][port%CFG.n]),
        .pace_o         (eg_pace[port/CFG.n][port%CFG.n]),
        .m_axis_tvalid_o(m_axis_tvalid_o[port]),
        .m_axis_tready_i(m_axis_tready_i[port]),
        .m_axis_tdata_o (m_axis_tdata_o[port]),
        .m_axis_tuser_o (m_axis_tuser_o[port]),
        .m_axis_tlast_o (m_axis_tlast_o[port]),
        .ev_o           (eg_ev[port])
    );
  end

  // Central points
  for (genvar cp = 0; cp < CP; cp++) begin : g_cp
    msf_time_base u_vomq_time_base (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .tb_i  (tb_group[(TB_CP+cp)/TB_FANOUT]),
        .tb_o  (tb_leaf[TB_CP+cp])
    );

    msf_vomq_bank #(
        .CFG(CFG)
    ) u_vomq_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .com_in_idx_i(MOD_W'(cp % CFG.k)),
        .tb_i        (tb_leaf[TB_CP+cp]),
        .in_i        (cp_in[cp]),
        .out_o       (cp_out[cp]),
        .occ_o       (cp_occ[cp]),
        .occ_slot_o  (cp_occ_slot[cp]),
        .ev_o        (cp_ev[cp])
    );
  end

  // Output modules
  for (genvar om = 0; om < CFG.k; om++) begin : g_om
    msf_time_base u_om_time_base (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .tb_i  (tb_group[(TB_OM+2*om)/TB_FANOUT]),
        .tb_o  (tb_leaf[TB_OM+2*om])
    );

    msf_om #(
        .CFG(CFG)
    ) u_om (
        .clk_i   (clk_i),
        .rst_ni  (rst_n),
        .om_idx_i(MOD_W'(om)),
        .tb_i    (tb_leaf[TB_OM+2*om]),
        .in_i    (om_in[om]),
        .eg_o    (om_eg[om]),
        .eg_rdy_i(eg_rdy[om]),
        .status_o(om_status[om]),
        .ev_o    (om_unit_ev[om])
    );

    msf_time_base u_credit_time_base (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .tb_i  (tb_group[(TB_OM+2*om+1)/TB_FANOUT]),
        .tb_o  (tb_leaf[TB_OM+2*om+1])
    );

    msf_credit_sched #(
        .CFG(CFG)
    ) u_credit_sched (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .om_idx_i    (MOD_W'(om)),
        .tb_i        (tb_leaf[TB_OM+2*om+1]),
        .cfg_i       (cfg),
        .share_i     (credit_share),
        .req_i       (om_req[om]),
        .crd_o       (om_crd[om]),
        .status_i    (om_status[om]),
        .pace_i      (eg_pace[om]),
        .plane_err_o (crd_plane_err[om]),
        .plane_corr_o(crd_plane_corr_unused[om])
    );

    // Pass the OM's slot-wide events in one cycle, since statistics count cycles
    always_comb begin
      om_ev[om] = tb_leaf[TB_OM+2*om].ph ? '0 : om_unit_ev[om];
      om_ev[om].plane_err = crd_plane_err[om];
    end
  end

`ifndef SYNTHESIS
  // Name the unit of a time base leaf
  function automatic string leaf_name(input int unsigned leaf);
    if (leaf < TB_CP) begin
      return $sformatf("%s of port %0d", leaf % 2 == 0 ? "VOQ manager" : "ingress scheduler",
                       leaf / 2);
    end
    if (leaf < TB_OM) return $sformatf("VOMQ bank %0d", leaf - TB_CP);
    if (leaf < TB_ALLOC) begin
      return $sformatf(
          "%s of OM %0d",
          (leaf - TB_OM) % 2 == 0 ? "output module" : "credit scheduler",
          (leaf - TB_OM) / 2
      );
    end
    return "slot allocator";
  endfunction

  // Find the first leaf that differs from the counter of the Clos core
  logic        leaves_agree;
  int unsigned leaf_wrong;
  tb_t         tb_wrong;

  always_comb begin
    leaves_agree = 1'b1;
    leaf_wrong   = 0;
    for (int leaf = TB_LEAVES - 1; leaf >= 0; leaf--) begin
      if (tb_leaf[leaf] != tb) begin
        leaves_agree = 1'b0;
        leaf_wrong   = leaf;
      end
    end
    tb_wrong = tb_leaf[leaf_wrong];
  end

  // Every leaf shows the counter of the Clos core in every cycle
  a_time_base_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_n) leaves_agree)
  else
    $error(
        "msf_fabric_cell: time base of the %s is slot %0d phase %0d, Clos core slot %0d phase %0d",
        leaf_name(
            leaf_wrong
        ),
        tb_wrong.slot,
        tb_wrong.ph,
        tb.slot,
        tb.ph
    );
`endif

endmodule
