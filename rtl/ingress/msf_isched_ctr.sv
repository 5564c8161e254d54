// Scheduler credit counters and sweeps

module msf_isched_ctr
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG       = CFG_64,
    parameter  type         crd_msg_t = msf_pkg::crd_msg_t,
    localparam int unsigned P         = CFG.n * CFG.k,
    localparam int unsigned NV        = P * NUM_CLS,
    localparam int unsigned VI_W      = $clog2(NV),
    localparam int unsigned OI_W      = $clog2(P),
    localparam int unsigned CRED_W    = $clog2(CFG.ibuf_cells + 1),
    localparam int unsigned K_W       = CFG.k > 1 ? $clog2(CFG.k) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic     [PORT_W-1:0] port_idx_i,
    input  logic                  ph_i,
    input  logic                  init_i,
    input  logic     [  VI_W-1:0] init_idx_i,
    input  logic     [      15:0] hold_time_i,
    input  logic     [      15:0] idle_time_i,
    // Enqueue of the previous slot
    input  logic                  enq_vld_i,
    input  logic     [  VI_W-1:0] enq_voq_i,
    // Credit message, valid in phase 1
    input  crd_msg_t              crd_i,
    input  logic     [   K_W-1:0] crd_om_i,
    // Credit of a cell that came back with a bad status, valid in phase 1
    input  logic                  ret_vld_i,
    input  logic     [  VI_W-1:0] ret_voq_i,
    // Request message read in phase 0, data in phase 1
    input  logic                  msg_re_i,
    input  req_ctr_e              msg_ctr_i,
    input  logic     [  VI_W-1:0] msg_idx_i,
    output logic     [ CTR_W-1:0] msg_val_o,
    // Credited counts
    output logic                  add_o,
    output logic     [  VI_W-1:0] add_voq_o,
    output logic     [CRED_W-1:0] add_val_o,
    output logic                  clr_o,
    output logic     [  VI_W-1:0] clr_voq_o,
    output logic                  inc_o,
    output logic     [  VI_W-1:0] inc_voq_o,
    output logic                  block_o,
    output logic     [  VI_W-1:0] block_voq_o,
    output logic     [  VI_W-1:0] rd_voq_o,
    input  logic     [CRED_W-1:0] rd_cred_i,
    input  logic                  stale_i,
    output logic                  visit_o,
    // Changed counters
    output logic                  chg_req_o,
    output logic     [  VI_W-1:0] chg_req_voq_o,
    output logic                  chg_ret_o,
    output logic     [  VI_W-1:0] chg_ret_voq_o,
    output logic                  chg_iuse_o,
    output logic     [  OI_W-1:0] chg_iuse_out_o,
    output logic                  chg_iret_o,
    output logic     [  OI_W-1:0] chg_iret_out_o,
    output logic                  plane_err_o
);

  localparam int unsigned VSW = $clog2(NV);
  localparam int unsigned OSW = $clog2(P);
  localparam int unsigned TIME_W = 17;
  localparam int unsigned AGE_W = TIME_W - VSW;
  localparam int unsigned IAGE_W = TIME_W - OSW;

  typedef logic [CTR_W-1:0] ctr_t;

  logic ph;
  assign ph = ph_i;

  // Table ports
  logic      [       1:0]            req_re;
  logic      [       1:0][ VI_W-1:0] req_raddr;
  logic      [       1:0][CTR_W-1:0] req_rdata;
  logic                              req_we;
  logic      [  VI_W-1:0]            req_waddr;
  ctr_t                              req_wdata;

  logic                              grant_re;
  logic      [  VI_W-1:0]            grant_raddr;
  ctr_t                              grant_rdata;
  logic                              grant_we;
  logic      [  VI_W-1:0]            grant_waddr;
  ctr_t                              grant_wdata;

  logic                              ret_re;
  logic      [  VI_W-1:0]            ret_raddr;
  ctr_t                              ret_rdata;
  logic                              ret_we;
  logic      [  VI_W-1:0]            ret_waddr;
  ctr_t                              ret_wdata;

  logic                              age_re;
  logic      [ AGE_W-1:0]            age_rdata;
  logic                              age_we;
  logic      [  VI_W-1:0]            age_waddr;
  logic      [ AGE_W-1:0]            age_wdata;

  logic                              park_re;
  ctr_t                              park_rdata;
  logic                              park_we;
  logic      [  OI_W-1:0]            park_waddr;
  ctr_t                              park_wdata;

  logic      [       1:0]            iuse_re;
  logic      [       1:0][ OI_W-1:0] iuse_raddr;
  logic      [       1:0][CTR_W-1:0] iuse_rdata;
  logic                              iuse_we;
  logic      [  OI_W-1:0]            iuse_waddr;
  ctr_t                              iuse_wdata;

  logic                              iret_re;
  logic      [  OI_W-1:0]            iret_raddr;
  ctr_t                              iret_rdata;
  logic                              iret_we;
  logic      [  OI_W-1:0]            iret_waddr;
  ctr_t                              iret_wdata;

  logic                              iage_re;
  logic      [IAGE_W-1:0]            iage_rdata;
  logic                              iage_we;
  logic      [  OI_W-1:0]            iage_waddr;
  logic      [IAGE_W-1:0]            iage_wdata;

  // Per-output idle credit state
  logic      [     P-1:0]            idle_held_q;
  logic      [     P-1:0]            idle_new_q;
  logic      [     P-1:0]            starved_q;

  // Enqueue stage
  logic                              enq_q;
  logic      [  VI_W-1:0]            enq_voq_q;
  logic      [  OI_W-1:0]            enq_out;
  logic                              enq_idle;

  // Credit message stages
  crd_body_t                         crd_body;
  crd_body_t                         unused_crd_data;
  logic                              crd_corr;
  logic                              crd_uncorr;
  logic                              crd_nonzero;
  logic                              crd_hdr_ok;
  logic                              crd_ctr_ok;
  logic      [  VI_W-1:0]            crd_voq;
  logic      [  OI_W-1:0]            crd_out;

  logic                              crd_err_q;
  logic                              crd_grant_q;
  logic                              crd_park_q;
  logic                              crd_abs_q;
  ctr_t                              crd_val_q;
  logic      [  VI_W-1:0]            crd_voq_q;
  logic      [  OI_W-1:0]            crd_out_q;

  ctr_t                              grant_new;
  ctr_t                              grant_delta;
  ctr_t                              grant_room;
  logic                              grant_fit;
  ctr_t                              park_new;
  ctr_t                              park_delta;
  logic                              held_after_sweep;
  logic                              park_fit;

  // Hold sweep stages
  logic      [  VI_W-1:0]            hold_ptr_q;
  logic                              hold_rd_q;
  logic                              hold_fire_q;
  logic                              hold_q;
  logic      [  VI_W-1:0]            hold_voq_q;
  logic      [ AGE_W-1:0]            hold_age_q;
  logic      [ AGE_W-1:0]            hold_lim_q;
  logic      [ AGE_W-1:0]            hold_age_inc;
  logic                              hold_fire;
  logic                              hold_skip;
  logic                              ret_q;
  logic      [  VI_W-1:0]            ret_voq_q;

  // Idle return sweep stages
  logic      [  OI_W-1:0]            idle_ptr_q;
  logic                              idle_q;
  logic                              idle_fire_q;
  logic      [  OI_W-1:0]            idle_out_q;
  logic      [IAGE_W-1:0]            idle_age_q;
  logic      [IAGE_W-1:0]            idle_lim_q;
  logic      [IAGE_W-1:0]            idle_age_inc;
  logic                              idle_fire;
  logic                              idle_ret_now;

  // Request message read
  req_ctr_e                          msg_ctr_q;

  // Counter tables
  msf_isched_table #(
      .WIDTH(CTR_W),
      .DEPTH(NV),
      .READS(2)
  ) u_req_tbl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (req_re),
      .raddr_i(req_raddr),
      .rdata_o(req_rdata),
      .we_i   (req_we),
      .waddr_i(req_waddr),
      .wdata_i(req_wdata)
  );

  msf_isched_table #(
      .WIDTH(CTR_W),
      .DEPTH(NV),
      .READS(1)
  ) u_grant_tbl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (grant_re),
      .raddr_i(grant_raddr),
      .rdata_o(grant_rdata),
      .we_i   (grant_we),
      .waddr_i(grant_waddr),
      .wdata_i(grant_wdata)
  );

  msf_isched_table #(
      .WIDTH(CTR_W),
      .DEPTH(NV),
      .READS(1)
  ) u_ret_tbl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ret_re),
      .raddr_i(ret_raddr),
      .rdata_o(ret_rdata),
      .we_i   (ret_we),
      .waddr_i(ret_waddr),
      .wdata_i(ret_wdata)
  );

  msf_isched_table #(
      .WIDTH(AGE_W),
      .DEPTH(NV),
      .READS(1)
  ) u_age_tbl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (age_re),
      .raddr_i(hold_ptr_q),
      .rdata_o(age_rdata),
      .we_i   (age_we),
      .waddr_i(age_waddr),
      .wdata_i(age_wdata)
  );

  msf_isched_table #(
      .WIDTH(CTR_W),
      .DEPTH(P),
      .READS(1)
  ) u_park_tbl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (park_re),
      .raddr_i(crd_out),
      .rdata_o(park_rdata),
      .we_i   (park_we),
      .waddr_i(park_waddr),
      .wdata_i(park_wdata)
  );

  msf_isched_table #(
      .WIDTH(CTR_W),
      .DEPTH(P),
      .READS(2)
  ) u_iuse_tbl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (iuse_re),
      .raddr_i(iuse_raddr),
      .rdata_o(iuse_rdata),
      .we_i   (iuse_we),
      .waddr_i(iuse_waddr),
      .wdata_i(iuse_wdata)
  );

  msf_isched_table #(
      .WIDTH(CTR_W),
      .DEPTH(P),
      .READS(1)
  ) u_iret_tbl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (iret_re),
      .raddr_i(iret_raddr),
      .rdata_o(iret_rdata),
      .we_i   (iret_we),
      .waddr_i(iret_waddr),
      .wdata_i(iret_wdata)
  );

  msf_isched_table #(
      .WIDTH(IAGE_W),
      .DEPTH(P),
      .READS(1)
  ) u_iage_tbl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (iage_re),
      .raddr_i(idle_ptr_q),
      .rdata_o(iage_rdata),
      .we_i   (iage_we),
      .waddr_i(iage_waddr),
      .wdata_i(iage_wdata)
  );

  // Decode the credit message
  msf_secded_dec #(
      .DATA_W(CRD_BODY_W)
  ) u_crd_dec (
      .cw_i    (crd_i),
      .data_o  (unused_crd_data),
      .corr_o  (crd_corr),
      .uncorr_o(crd_uncorr)
  );

  assign crd_body = crd_i.b;
  assign crd_nonzero = |crd_i;
  assign crd_hdr_ok = crd_nonzero && !crd_corr && !crd_uncorr && crd_body.dst == port_idx_i;
  assign crd_ctr_ok  = crd_hdr_ok && crd_body.vld && 32'(crd_body.out) < P
                       && crd_body.out[OI_W-1:OI_W-K_W] == crd_om_i
                       && (crd_body.ctr == CCTR_GRANT || crd_body.ctr == CCTR_PARK);
  assign crd_out = crd_body.out[OI_W-1:0];
  assign crd_voq = {crd_out, crd_body.cls};

  // Schedule the table reads by phase
  assign enq_out = enq_voq_q[VI_W-1:CLS_W];

  always_comb begin
    req_re      = '0;
    req_raddr   = '0;
    grant_re    = 1'b0;
    grant_raddr = '0;
    ret_re      = 1'b0;
    ret_raddr   = '0;
    age_re      = 1'b0;
    park_re     = 1'b0;
    iuse_re     = '0;
    iuse_raddr  = '0;
    iret_re     = 1'b0;
    iret_raddr  = '0;
    iage_re     = 1'b0;
    if (!init_i) begin
      if (!ph) begin
        // Enqueue, message and sweep ages
        req_re[0]     = enq_vld_i;
        req_raddr[0]  = enq_voq_i;
        grant_re      = enq_vld_i;
        grant_raddr   = enq_voq_i;
        iuse_re[0]    = enq_vld_i;
        iuse_raddr[0] = enq_voq_i[VI_W-1:CLS_W];
        age_re        = 1'b1;
        iage_re       = 1'b1;
        req_re[1]     = msg_re_i && msg_ctr_i == RCTR_REQ;
        req_raddr[1]  = msg_idx_i;
        ret_re        = msg_re_i && msg_ctr_i == RCTR_RET;
        ret_raddr     = msg_idx_i;
        iuse_re[1]    = msg_re_i && msg_ctr_i == RCTR_IUSE;
        iuse_raddr[1] = msg_idx_i[OI_W-1:0];
        iret_re       = msg_re_i && msg_ctr_i == RCTR_IRET;
        iret_raddr    = msg_idx_i[OI_W-1:0];
      end else begin
        // Credit message, hold sweep or bad-status return, idle sweep
        grant_re     = crd_ctr_ok && crd_body.ctr == CCTR_GRANT;
        grant_raddr  = crd_voq;
        req_re[1]    = grant_re;
        req_raddr[1] = crd_voq;
        park_re      = crd_ctr_ok && crd_body.ctr == CCTR_PARK;
        req_re[0]    = hold_fire && !ret_vld_i;
        req_raddr[0] = hold_ptr_q;
        ret_re       = ret_vld_i || hold_fire;
        ret_raddr    = ret_vld_i ? ret_voq_i : hold_ptr_q;
        iret_re      = idle_fire;
        iret_raddr   = idle_ptr_q;
      end
    end
  end

  // Register the enqueue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_q     <= 1'b0;
      enq_voq_q <= '0;
    end else if (!ph) begin
      enq_q     <= enq_vld_i && !init_i;
      enq_voq_q <= enq_voq_i;
    end
  end

  assign enq_idle = (req_rdata[0] == grant_rdata) && idle_held_q[enq_out];

  // Register the credit message
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_err_q   <= 1'b0;
      crd_grant_q <= 1'b0;
      crd_park_q  <= 1'b0;
      crd_abs_q   <= 1'b0;
      crd_val_q   <= '0;
      crd_voq_q   <= '0;
      crd_out_q   <= '0;
    end else if (ph) begin
      crd_err_q   <= !init_i && crd_nonzero && (!crd_hdr_ok || (crd_body.vld && !crd_ctr_ok));
      crd_grant_q <= !init_i && crd_ctr_ok && crd_body.ctr == CCTR_GRANT;
      crd_park_q  <= !init_i && crd_ctr_ok && crd_body.ctr == CCTR_PARK;
      crd_abs_q   <= crd_body.abs;
      crd_val_q   <= crd_body.val;
      crd_voq_q   <= crd_voq;
      crd_out_q   <= crd_out;
    end else begin
      crd_err_q   <= 1'b0;
      crd_grant_q <= 1'b0;
      crd_park_q  <= 1'b0;
    end
  end

  // Check a granted change against the open requests
  assign grant_new = crd_abs_q ? crd_val_q : grant_rdata + crd_val_q;
  assign grant_delta = grant_new - grant_rdata;
  assign grant_room = req_rdata[1] - grant_rdata;
  assign grant_fit = grant_delta <= grant_room;

  // Check a parked change against the idle credit held
  assign park_new = crd_abs_q ? crd_val_q : park_rdata + crd_val_q;
  assign park_delta = park_new - park_rdata;
  assign held_after_sweep = idle_held_q[crd_out_q] && !(idle_ret_now && idle_out_q == crd_out_q);
  assign park_fit         = (park_delta == '0)
                            || (!held_after_sweep && park_delta == ctr_t'(1))
                            || (held_after_sweep && park_delta == '1);

  // Round both limits up to whole sweeps, so no credit returns early
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_lim_q <= '0;
      idle_lim_q <= '0;
    end else begin
      hold_lim_q <= AGE_W'((TIME_W'(hold_time_i) + TIME_W'(NV - 1)) >> VSW);
      idle_lim_q <= IAGE_W'((TIME_W'(idle_time_i) + TIME_W'(P - 1)) >> OSW);
    end
  end

  // Age the head of every VOQ, one per slot
  assign hold_age_inc = (&age_rdata) ? age_rdata : age_rdata + 1'b1;
  assign hold_skip = ret_vld_i;
  assign hold_fire = ph && hold_rd_q && !hold_skip && stale_i && hold_age_inc >= hold_lim_q;
  assign rd_voq_o = ph ? hold_ptr_q : hold_voq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_ptr_q  <= '0;
      hold_rd_q   <= 1'b0;
      hold_q      <= 1'b0;
      hold_fire_q <= 1'b0;
      hold_voq_q  <= '0;
      hold_age_q  <= '0;
      ret_q       <= 1'b0;
      ret_voq_q   <= '0;
    end else if (!ph) begin
      hold_rd_q   <= !init_i;
      hold_q      <= 1'b0;
      hold_fire_q <= 1'b0;
      ret_q       <= 1'b0;
    end else begin
      hold_rd_q   <= 1'b0;
      hold_q      <= hold_rd_q && !hold_skip;
      hold_fire_q <= hold_fire;
      hold_voq_q  <= hold_ptr_q;
      hold_age_q  <= (hold_fire || !stale_i) ? '0 : hold_age_inc;
      ret_q       <= ret_vld_i && !init_i;
      ret_voq_q   <= ret_voq_i;
      if (hold_rd_q && !hold_skip) begin
        hold_ptr_q <= hold_ptr_q + 1'b1;
      end
    end
  end

  assign visit_o = ph && hold_rd_q && !hold_skip;

  // Age every idle credit, one output per slot
  assign idle_age_inc = (&iage_rdata) ? iage_rdata : iage_rdata + 1'b1;
  assign idle_fire    = ph && hold_rd_q && idle_held_q[idle_ptr_q] && !idle_new_q[idle_ptr_q]
                        && starved_q[idle_ptr_q] && idle_age_inc >= idle_lim_q;
  assign idle_ret_now = !ph && idle_fire_q && idle_held_q[idle_out_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_ptr_q  <= '0;
      idle_q      <= 1'b0;
      idle_fire_q <= 1'b0;
      idle_out_q  <= '0;
      idle_age_q  <= '0;
    end else if (!ph) begin
      idle_q      <= 1'b0;
      idle_fire_q <= 1'b0;
    end else begin
      idle_q <= hold_rd_q;
      idle_fire_q <= idle_fire;
      idle_out_q <= idle_ptr_q;
      idle_age_q  <= (idle_fire || !idle_held_q[idle_ptr_q] || idle_new_q[idle_ptr_q])
                     ? '0 : idle_age_inc;
      if (hold_rd_q) begin
        idle_ptr_q <= (32'(idle_ptr_q) == P - 1) ? '0 : idle_ptr_q + 1'b1;
      end
    end
  end

  // Write the tables
  always_comb begin
    req_we      = 1'b0;
    req_waddr   = '0;
    req_wdata   = '0;
    grant_we    = 1'b0;
    grant_waddr = '0;
    grant_wdata = '0;
    ret_we      = 1'b0;
    ret_waddr   = '0;
    ret_wdata   = '0;
    age_we      = 1'b0;
    age_waddr   = hold_voq_q;
    age_wdata   = hold_age_q;
    park_we     = 1'b0;
    park_waddr  = crd_out_q;
    park_wdata  = park_new;
    iuse_we     = 1'b0;
    iuse_waddr  = enq_out;
    iuse_wdata  = iuse_rdata[0] + 1'b1;
    iret_we     = 1'b0;
    iret_waddr  = idle_out_q;
    iret_wdata  = iret_rdata + 1'b1;
    iage_we     = 1'b0;
    iage_waddr  = idle_out_q;
    iage_wdata  = idle_age_q;
    if (init_i) begin
      req_we      = 1'b1;
      req_waddr   = init_idx_i;
      grant_we    = 1'b1;
      grant_waddr = init_idx_i;
      ret_we      = 1'b1;
      ret_waddr   = init_idx_i;
      age_we      = 1'b1;
      age_waddr   = init_idx_i;
      age_wdata   = '0;
      park_we     = 1'b1;
      park_waddr  = init_idx_i[OI_W-1:0];
      park_wdata  = '0;
      iuse_we     = 1'b1;
      iuse_waddr  = init_idx_i[OI_W-1:0];
      iuse_wdata  = '0;
      iret_we     = 1'b1;
      iret_waddr  = init_idx_i[OI_W-1:0];
      iret_wdata  = '0;
      iage_we     = 1'b1;
      iage_waddr  = init_idx_i[OI_W-1:0];
      iage_wdata  = '0;
    end else if (ph) begin
      // Enqueue takes the idle credit or asks for one
      req_we    = enq_q && !enq_idle;
      req_waddr = enq_voq_q;
      req_wdata = req_rdata[0] + 1'b1;
      iuse_we   = enq_q && enq_idle;
    end else begin
      // Granted credits
      grant_we    = crd_grant_q && grant_fit;
      grant_waddr = crd_voq_q;
      grant_wdata = grant_new;
      park_we     = crd_park_q && park_fit;
      // Hold return or bad-status return
      req_we      = hold_fire_q;
      req_waddr   = hold_voq_q;
      req_wdata   = req_rdata[0] + ctr_t'(rd_cred_i);
      ret_we      = hold_fire_q || ret_q;
      ret_waddr   = ret_q ? ret_voq_q : hold_voq_q;
      ret_wdata   = ret_rdata + (ret_q ? ctr_t'(1) : ctr_t'(rd_cred_i));
      age_we      = hold_q;
      iret_we     = idle_ret_now;
      iage_we     = idle_q;
    end
  end

  // Drive credited-count changes
  assign add_o = !ph && crd_grant_q && grant_fit;
  assign add_voq_o = crd_voq_q;
  assign add_val_o = CRED_W'(grant_delta);
  assign clr_o = !ph && hold_fire_q;
  assign clr_voq_o = hold_voq_q;
  assign block_o = !ph && hold_fire_q;
  assign block_voq_o = hold_voq_q;
  assign inc_o = ph && enq_q && enq_idle;
  assign inc_voq_o = enq_voq_q;

  // Report changed counters
  assign chg_req_o = (ph && enq_q && !enq_idle) || (!ph && hold_fire_q);
  assign chg_req_voq_o = ph ? enq_voq_q : hold_voq_q;
  assign chg_ret_o = !ph && (hold_fire_q || ret_q);
  assign chg_ret_voq_o = ret_q ? ret_voq_q : hold_voq_q;
  assign chg_iuse_o = ph && enq_q && enq_idle;
  assign chg_iuse_out_o = enq_out;
  assign chg_iret_o = idle_ret_now;
  assign chg_iret_out_o = idle_out_q;

  assign plane_err_o = (!ph && crd_err_q) || (!ph && crd_grant_q && !grant_fit)
                       || (!ph && crd_park_q && !park_fit);

  // Update the idle credit state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_held_q <= '0;
      idle_new_q  <= '0;
      starved_q   <= '0;
    end else if (ph) begin
      if (enq_q && enq_idle) begin
        idle_held_q[enq_out] <= 1'b0;
      end
      if (hold_rd_q) begin
        idle_new_q[idle_ptr_q] <= 1'b0;
      end
      if (crd_hdr_ok && !init_i) begin
        for (int unsigned d = 0; d < CFG.n; d++) begin
          starved_q[32'(crd_om_i)*CFG.n+d] <= crd_body.starved[d];
        end
      end
    end else begin
      if (idle_ret_now) begin
        idle_held_q[idle_out_q] <= 1'b0;
      end
      if (crd_park_q && park_fit && park_delta != '0) begin
        idle_held_q[crd_out_q] <= (park_delta == ctr_t'(1));
        if (park_delta == ctr_t'(1)) begin
          idle_new_q[crd_out_q] <= 1'b1;
        end
      end
    end
  end

  // Return data for the request message
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_ctr_q <= RCTR_REQ;
    end else if (!ph) begin
      msg_ctr_q <= msg_ctr_i;
    end
  end

  always_comb begin
    unique case (msg_ctr_q)
      RCTR_REQ:  msg_val_o = req_rdata[1];
      RCTR_RET:  msg_val_o = ret_rdata;
      RCTR_IUSE: msg_val_o = iuse_rdata[1];
      default:   msg_val_o = iret_rdata;
    endcase
  end

`ifndef SYNTHESIS
  a_hold_n_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clr_o |-> rd_cred_i != '0)
  else $error("msf_isched_ctr: hold return of a VOQ without credited cells");

  a_enq_no_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_i |-> !enq_vld_i)
  else $error("msf_isched_ctr: enqueue during table initialization");

  a_ret_hold_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ret_q && hold_fire_q))
  else $error("msf_isched_ctr: hold return and bad-status return in one slot");

  a_idle_sweep_mod :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(idle_ptr_q) < P)
  else $error("msf_isched_ctr: idle sweep pointer out of range");
`endif

endmodule
