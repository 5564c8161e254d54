// Fabric cover points

module msf_cover_fabric
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_64,
    localparam int unsigned P   = CFG.n * CFG.k,
    localparam int unsigned CP  = CFG.m * CFG.k
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           rst_n,
    input logic           [    P-1:0]                     s_axis_tvalid_i,
    input logic           [    P-1:0]                     s_axis_tready_o,
    input logic           [    P-1:0][S_TUSER_W-1:0]      s_axis_tuser_i,
    input logic           [    P-1:0]                     s_axis_tlast_i,
    input logic           [    P-1:0]                     m_axis_tvalid_o,
    input logic           [    P-1:0]                     m_axis_tready_i,
    input logic           [    P-1:0][M_TUSER_W-1:0]      m_axis_tuser_o,
    input logic           [    P-1:0]                     m_axis_tlast_o,
    input logic                                           psel_i,
    input logic                                           penable_i,
    input logic                                           pready_o,
    input logic                                           pslverr_o,
    input logic                                           irq_o,
    input cfg_regs_t                                      cfg,
    input tb_t                                            tb,
    input in_ev_t         [    P-1:0]                     in_ev,
    input eg_ev_t         [    P-1:0]                     eg_ev,
    input cp_ev_t         [   CP-1:0]                     cp_ev,
    input om_ev_t         [CFG.k-1:0]                     om_ev,
    input om_out_status_t [CFG.k-1:0][    CFG.n-1:0]      om_status,
    input grant_t         [    P-1:0]                     grant,
    input cnt_rpt_t       [    P-1:0]                     cnt_rpt,
    input req_word_t      [    P-1:0]                     port_req,
    input crd_word_t      [CFG.k-1:0][    CFG.n-1:0]      om_crd,
    input logic           [   CP-1:0][    CFG.k-1:0][5:0] cp_occ,
    input logic                                           stat_rd
);

  localparam int unsigned DST_W = 8;
  localparam int unsigned RSVD_LSB = 11;

  // Delivered cells by source, output and class
  covergroup cg_delivered with function sample (
      int unsigned src, int unsigned dst, int unsigned cls
  );
    cp_src: coverpoint src {bins port[] = {[0 : P - 1]};}
    cp_dst: coverpoint dst {bins port[] = {[0 : P - 1]};}
    cp_cls: coverpoint cls {bins cls[] = {[0 : NUM_CLS - 1]};}
    x_pair: cross cp_src, cp_dst;
    x_out_cls: cross cp_dst, cp_cls;
  endgroup

  // Credit cap values in use
  covergroup cg_cap @(posedge clk_i);
    cp_cap: coverpoint cfg.credit_cap iff (rst_ni) {
      bins cap_1 = {1}; bins cap_8 = {8}; bins cap_32 = {32}; bins cap_128 = {128};
    }
  endgroup

  // Granted classes at the allocator
  covergroup cg_grant with function sample (int unsigned cls);
    cp_cls: coverpoint cls {bins cls[] = {[0 : NUM_CLS - 1]};}
  endgroup

  cg_delivered delivered = new();
  cg_cap cap = new();
  cg_grant granted = new();

  // Sample delivered cells and grants
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int port = 0; port < P; port++) begin
        if (m_axis_tvalid_o[port] && m_axis_tready_i[port] && m_axis_tlast_o[port]) begin
          delivered.sample(int'(m_axis_tuser_o[port][5:0]), port, int'(m_axis_tuser_o[port][7:6]));
        end
        if (grant[port].vld) granted.sample(int'(grant[port].cls));
      end
    end
  end

  // Track beats on both sides
  logic [P-1:0] in_mid_q;
  logic [P-1:0] in_third;
  logic [P-1:0] in_second_q;
  logic [P-1:0] eg_mid_q;
  logic [P-1:0] malformed_seen_q;
  logic [P-1:0] in_take;
  logic [P-1:0] eg_take;

  assign in_take = s_axis_tvalid_i & s_axis_tready_o;
  assign eg_take = m_axis_tvalid_o & m_axis_tready_i;

  // Clear the beat trackers in reset, because the models start from random state
  always_ff @(posedge clk_i) begin
    for (int port = 0; port < P; port++) begin
      if (!rst_ni) begin
        in_mid_q[port] <= 1'b0;
        in_second_q[port] <= 1'b0;
        eg_mid_q[port] <= 1'b0;
        malformed_seen_q[port] <= 1'b0;
      end else begin
        if (in_take[port]) begin
          in_mid_q[port] <= !s_axis_tlast_i[port];
          in_second_q[port] <= in_mid_q[port] && !s_axis_tlast_i[port];
        end
        if (eg_take[port]) eg_mid_q[port] <= !m_axis_tlast_o[port];
        if (in_ev[port].malformed) malformed_seen_q[port] <= 1'b1;
      end
    end
  end

  assign in_third = in_take & in_second_q;

  // Receiver cases
  logic [P-1:0] one_beat;
  logic [P-1:0] rsvd_good;
  logic [P-1:0] resumed;
  logic [P-1:0] in_gap;
  logic [P-1:0] eg_stall_mid;

  always_comb begin
    for (int port = 0; port < P; port++) begin
      one_beat[port] = in_take[port] && !in_mid_q[port] && s_axis_tlast_i[port];
      rsvd_good[port] = in_take[port] && !in_mid_q[port]
                        && s_axis_tuser_i[port][S_TUSER_W-1:RSVD_LSB] != '0
                        && int'(s_axis_tuser_i[port][DST_W-1:0]) < P
                        && int'(s_axis_tuser_i[port][RSVD_LSB-1:DST_W]) < NUM_CLS;
      resumed[port] = malformed_seen_q[port] && in_ev[port].rx_cell;
      in_gap[port] = rst_ni && in_mid_q[port] && !s_axis_tvalid_i[port];
      eg_stall_mid[port] = rst_ni && eg_mid_q[port] && m_axis_tvalid_o[port] && !m_axis_tready_i[port];
    end
  end

  // Reduce events over ports and stages
  in_ev_t in_any;
  eg_ev_t eg_any;
  cp_ev_t cp_any;
  om_ev_t om_any;
  logic vomq_loaded;
  logic vomq_full;
  logic om_loaded;
  logic voq_loaded;
  logic queued_grant;
  logic off_plan;
  logic cap_starved;
  logic [P-1:0] req_abs;
  logic [P-1:0] req_inc;
  logic [CFG.k-1:0][CFG.n-1:0] crd_abs;
  logic [CFG.k-1:0][CFG.n-1:0] crd_inc;

  always_comb begin
    in_any = '0;
    eg_any = '0;
    cp_any = '0;
    om_any = '0;
    vomq_loaded = 1'b0;
    vomq_full = 1'b0;
    om_loaded = 1'b0;
    voq_loaded = 1'b0;
    queued_grant = 1'b0;
    off_plan = 1'b0;
    cap_starved = 1'b0;
    for (int port = 0; port < P; port++) begin
      in_any |= in_ev[port];
      eg_any |= eg_ev[port];
      voq_loaded |= cnt_rpt[port] != '0;
      queued_grant |= grant[port].vld && grant[port].q != '0;
      req_abs[port] = port_req[port].b.abs;
      req_inc[port] = !port_req[port].b.abs && port_req[port].b.payload != '0;
    end
    for (int cp = 0; cp < CP; cp++) begin
      cp_any |= cp_ev[cp];
      for (int om = 0; om < CFG.k; om++) begin
        vomq_loaded |= cp_occ[cp][om] != '0;
        vomq_full |= int'(cp_occ[cp][om]) >= CFG.vomq_depth;
      end
    end
    for (int om = 0; om < CFG.k; om++) begin
      om_any |= om_ev[om];
      for (int out = 0; out < CFG.n; out++) begin
        om_loaded |= !om_status[om][out].empty;
        off_plan |= om_status[om][out].stop;
        cap_starved |= om_crd[om][out].b.starved != '0;
        crd_abs[om][out] = om_crd[om][out].b.abs;
        crd_inc[om][out] = !om_crd[om][out].b.abs && om_crd[om][out].b.payload != '0;
      end
    end
  end

  // Remember the previous cycle, across resets
  logic                             rst_q;
  logic                             loaded_q;
  logic                             off_plan_q;
  logic [           7:0]            cap_q;
  logic [ MAX_PORTS-1:0]            port_en_out_q;
  logic [     CFG.k-1:0][CFG.n-1:0] om_empty_q;
  logic [SLOT_W_MAX-1:0]            slot_q;
  logic [         P-1:0]            req_inc_q;
  logic [     CFG.k-1:0][CFG.n-1:0] crd_inc_q;
  logic                             irq_q;

  always_ff @(posedge clk_i) begin
    rst_q <= rst_ni;
    loaded_q <= vomq_loaded && om_loaded && voq_loaded;
    off_plan_q <= off_plan;
    cap_q <= cfg.credit_cap;
    port_en_out_q <= cfg.port_en_out;
    for (int om = 0; om < CFG.k; om++) begin
      for (int out = 0; out < CFG.n; out++) om_empty_q[om][out] <= om_status[om][out].empty;
    end
    slot_q <= tb.slot;
    req_inc_q <= req_inc;
    crd_inc_q <= crd_inc;
    irq_q <= irq_o;
  end

  // Output disabled with cells queued for it
  logic out_disabled_loaded;

  always_comb begin
    out_disabled_loaded = 1'b0;
    for (int om = 0; om < CFG.k; om++) begin
      for (int out = 0; out < CFG.n; out++) begin
        out_disabled_loaded |= port_en_out_q[om*CFG.n+out] && !cfg.port_en_out[om*CFG.n+out]
                               && !om_empty_q[om][out];
      end
    end
  end

  // Ingress receiver
  cp_bad_dst :
  cover property (@(posedge clk_i) rst_n && in_any.bad_dst);
  cp_bad_cls :
  cover property (@(posedge clk_i) rst_n && in_any.bad_cls);
  cp_malformed :
  cover property (@(posedge clk_i) rst_n && in_any.malformed);
  cp_reserved_good :
  cover property (@(posedge clk_i) rst_n && rsvd_good != '0);
  cp_one_beat :
  cover property (@(posedge clk_i) rst_n && one_beat != '0);
  cp_three_beat :
  cover property (@(posedge clk_i) rst_n && in_third != '0);
  cp_rx_resume :
  cover property (@(posedge clk_i) rst_n && resumed != '0);
  cp_in_valid_gap :
  cover property (@(posedge clk_i) rst_n && in_gap != '0);

  // Egress
  cp_eg_ready_mid :
  cover property (@(posedge clk_i) rst_n && eg_stall_mid != '0);

  // Reset
  cp_reset_loaded :
  cover property (@(posedge clk_i) !rst_ni && rst_q && loaded_q);
  cp_reset_first_apb :
  cover property (@(posedge clk_i) rst_ni && !rst_q && psel_i);
  cp_reset_first_cell :
  cover property (@(posedge clk_i) rst_ni && !rst_q && s_axis_tvalid_i != '0);

  // Credits and plan
  cp_cap_change :
  cover property (@(posedge clk_i) rst_ni && cfg.credit_cap != cap_q && (vomq_loaded || om_loaded));
  cp_cap_starved :
  cover property (@(posedge clk_i) rst_n && cap_starved);
  cp_off_plan :
  cover property (@(posedge clk_i) rst_ni && off_plan && !off_plan_q);
  cp_rejoin_plan :
  cover property (@(posedge clk_i) rst_ni && !off_plan && off_plan_q);
  cp_req_resync_race :
  cover property (@(posedge clk_i) rst_n && (req_abs & req_inc_q) != '0);
  cp_crd_resync_race :
  cover property (@(posedge clk_i) rst_n && (crd_abs & crd_inc_q) != '0);

  // Allocator and VOMQs
  cp_queued_grant :
  cover property (@(posedge clk_i) rst_n && queued_grant);
  cp_vomq_full :
  cover property (@(posedge clk_i) rst_n && vomq_full);
  cp_slot_wrap_loaded :
  cover property (@(posedge clk_i) rst_ni && tb.slot < slot_q && vomq_loaded);
  cp_void_sent :
  cover property (@(posedge clk_i) rst_n && in_any.void_sent);
  cp_void_drop :
  cover property (@(posedge clk_i) rst_n && om_any.void_drop != '0);
  cp_out_disabled_loaded :
  cover property (@(posedge clk_i) rst_ni && out_disabled_loaded);

  // Congestion drops
  cp_thr_drop :
  cover property (@(posedge clk_i) rst_n && in_any.thr_drop);
  cp_full_drop :
  cover property (@(posedge clk_i) rst_n && in_any.full_drop);

  // Registers
  cp_pslverr :
  cover property (@(posedge clk_i) rst_n && psel_i && penable_i && pready_o && pslverr_o);
  cp_irq :
  cover property (@(posedge clk_i) rst_ni && irq_o && !irq_q);
  cp_stat_read :
  cover property (@(posedge clk_i) rst_n && stat_rd);

  // Errors, corrected and uncorrectable
  cp_ecc_corr :
  cover property (@(posedge clk_i) rst_n && (in_any.ecc_corr || cp_any.ecc_corr || om_any.ecc_corr != '0));
  cp_ecc_uncorr :
  cover property (@(posedge clk_i) rst_n && (in_any.ecc_uncorr || cp_any.ecc_uncorr || om_any.ecc_uncorr != '0));
  cp_hdr_drop :
  cover property (@(posedge clk_i) rst_n && (in_any.hdr_drop || cp_any.hdr_drop || om_any.hdr_drop != '0 || eg_any.hdr_drop));
  cp_q_mismatch :
  cover property (@(posedge clk_i) rst_n && (in_any.q_mismatch || om_any.q_mismatch != '0));
  cp_plane_err :
  cover property (@(posedge clk_i) rst_n && (in_any.plane_err || om_any.plane_err != '0));
  cp_fatal :
  cover property (@(posedge clk_i) rst_n && (in_any.fatal || om_any.fatal));
  cp_seq_gap :
  cover property (@(posedge clk_i) rst_n && eg_any.seq_gap);
  cp_seq_repeat :
  cover property (@(posedge clk_i) rst_n && eg_any.seq_repeat);
  cp_err_marked :
  cover property (@(posedge clk_i) rst_n && eg_any.err_marked);

endmodule

bind msf_fabric_cell msf_cover_fabric #(.CFG(CFG)) u_cover_fabric (.*);
