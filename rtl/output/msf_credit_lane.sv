// Counter tables and credit messages of one source lane

module msf_credit_lane
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG       = CFG_64,
    parameter  type         crd_msg_t = msf_pkg::crd_msg_t,
    parameter  int unsigned S_IDX     = 0,
    parameter  int unsigned BUDGET_W  = 4,
    localparam int unsigned P         = CFG.n * CFG.k,
    localparam int unsigned SRC_W     = $clog2(P),
    localparam int unsigned N         = CFG.n,
    localparam int unsigned K         = CFG.k
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic     [MOD_W-1:0]                                          om_idx_i,
    input  tb_t                                                           tb_i,
    input  logic     [      7:0]                                          resync_interval_i,
    input  logic                                                          msg_vld_i,
    input  logic                                                          msg_abs_i,
    input  req_ctr_e                                                      msg_ctr_i,
    input  logic     [MOD_W-1:0]                                          msg_im_i,
    input  logic     [SUB_W-1:0]                                          msg_out_i,
    input  logic     [CLS_W-1:0]                                          msg_cls_i,
    input  logic     [CTR_W-1:0]                                          msg_val_i,
    input  logic     [    K-1:0][       N-1:0][NUM_CLS-1:0][BUDGET_W-1:0] budget_i,
    input  logic     [    K-1:0][       N-1:0]                            park_pend_i,
    input  logic     [    N-1:0]                                          grant_vld_i,
    input  logic     [    N-1:0][   CLS_W-1:0]                            grant_cls_i,
    input  logic     [    N-1:0][   SRC_W-1:0]                            grant_src_i,
    input  logic     [    N-1:0]                                          park_vld_i,
    input  logic     [    N-1:0][   SRC_W-1:0]                            park_src_i,
    input  logic     [    N-1:0]                                          starved_i,
    input  logic     [    N-1:0][         8:0]                            outstanding_i,
    output logic     [      1:0]                                          up_vld_o,
    output logic     [      1:0][   SUB_W-1:0]                            up_out_o,
    output logic     [      1:0][   CLS_W-1:0]                            up_cls_o,
    output logic     [      1:0][   MOD_W-1:0]                            up_im_o,
    output logic     [      1:0][BUDGET_W-1:0]                            up_delta_o,
    output logic                                                          ret_vld_o,
    output logic     [SUB_W-1:0]                                          ret_out_o,
    output logic     [CTR_W-1:0]                                          ret_amount_o,
    output logic                                                          idle_vld_o,
    output logic     [SUB_W-1:0]                                          idle_out_o,
    output logic     [MOD_W-1:0]                                          idle_im_o,
    output logic                                                          idle_hold_o,
    output logic                                                          range_err_o,
    output logic                                                          busy_o,
    output crd_msg_t                                                      crd_o
);

  localparam int unsigned N_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned K_W = (K > 1) ? $clog2(K) : 1;
  localparam int unsigned GrantCtrs = N * NUM_CLS;
  localparam int unsigned NumCtrs = GrantCtrs + N;
  localparam int unsigned CtrIdxW = $clog2(NumCtrs);
  localparam int unsigned IdleBase = K * GrantCtrs;
  localparam int unsigned Depth = K * NumCtrs;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam logic [BUDGET_W-1:0] BudgetMax = '1;
  localparam logic [CtrIdxW-1:0] LastCtr = CtrIdxW'(NumCtrs - 1);

  // Word of one (source, output, class): request copy, allowance handed to
  // the output, return copy and granted value last sent. An idle word of one
  // (source, output) holds parked, used copy, returned copy and parked value
  // last sent in the same places.
  typedef struct packed {
    logic [CTR_W-1:0] req;
    logic [CTR_W-1:0] allow;
    logic [CTR_W-1:0] ret;
    logic [CTR_W-1:0] sent;
  } ctr_word_t;

  typedef struct packed {
    logic [CTR_W-1:0] park;
    logic [CTR_W-1:0] used;
    logic [CTR_W-1:0] back;
    logic [CTR_W-1:0] sent;
  } idle_word_t;

  localparam int unsigned WordW = $bits(ctr_word_t);

  typedef struct packed {
    logic             vld;
    logic             abs;
    req_ctr_e         ctr;
    logic [MOD_W-1:0] im;
    logic [SUB_W-1:0] out;
    logic [CLS_W-1:0] cls;
    logic [CTR_W-1:0] val;
  } req_op_t;

  typedef struct packed {
    logic               vld;
    logic               abs;
    logic [CtrIdxW-1:0] ctr;
    logic [K_W-1:0]     im;
  } crd_op_t;

  logic                                                        busy_q;
  logic      [           AddrW-1:0]                            init_addr_q;

  logic                                                        ram_re;
  logic      [           AddrW-1:0]                            ram_raddr;
  logic      [           WordW-1:0]                            ram_rdata;
  logic                                                        ram_we;
  logic      [           AddrW-1:0]                            ram_waddr;
  logic      [           WordW-1:0]                            ram_wdata;
  logic                                                        byp_q;
  logic      [           WordW-1:0]                            byp_word_q;
  logic      [           WordW-1:0]                            word;

  req_op_t                                                     req_op_q;
  logic      [           AddrW-1:0]                            req_addr;
  logic                                                        req_we;
  logic      [           AddrW-1:0]                            req_waddr_q;
  logic      [           WordW-1:0]                            req_wdata;
  logic                                                        req_err;

  logic      [             K_W-1:0]                            crd_im;
  logic      [             K_W-1:0]                            crd_im_q;
  logic      [               K-1:0][        7:0]               count_q;
  logic      [               K-1:0][CtrIdxW-1:0]               abs_ptr_q;
  logic      [               K-1:0][CtrIdxW-1:0]               rr_ptr_q;
  logic      [               K-1:0][NumCtrs-1:0]               dirty_q;
  logic      [         NumCtrs-1:0]                            dirty_set      [K];
  logic      [               K-1:0][NumCtrs-1:0]               dirty_next;
  logic      [         NumCtrs-1:0]                            port_dirty;
  logic      [         CtrIdxW-1:0]                            rr_pick;
  logic                                                        rr_any;
  crd_op_t                                                     crd_sel;
  crd_op_t                                                     crd_op_q;
  logic      [           AddrW-1:0]                            crd_addr;
  logic      [           AddrW-1:0]                            crd_waddr_q;
  logic                                                        crd_we;
  logic      [           WordW-1:0]                            crd_wdata;
  crd_body_t                                                   crd_body;
  logic      [$bits(crd_msg_t)-1:0]                            crd_cw;
  crd_msg_t                                                    crd_q;

  logic                                                        up_req_vld_q;
  logic      [           SUB_W-1:0]                            up_req_out_q;
  logic      [           CLS_W-1:0]                            up_req_cls_q;
  logic      [           MOD_W-1:0]                            up_req_im_q;
  logic      [        BUDGET_W-1:0]                            up_req_delta_q;
  logic                                                        up_crd_vld;
  logic      [        BUDGET_W-1:0]                            up_crd_delta;
  logic                                                        ret_vld_q;
  logic      [           SUB_W-1:0]                            ret_out_q;
  logic      [           CTR_W-1:0]                            ret_amount_q;
  logic                                                        range_err_q;
  logic                                                        idle_vld_d;
  logic                                                        idle_hold_d;
  logic                                                        idle_vld_q;
  logic      [           SUB_W-1:0]                            idle_out_q;
  logic      [           MOD_W-1:0]                            idle_im_q;
  logic                                                        idle_hold_q;
  logic                                                        idle_written;
  logic                                                        pend_next;
  logic                                                        req_pend_q;
  logic      [        BUDGET_W-1:0]                            budget_next;
  logic      [        BUDGET_W-1:0]                            req_budget_q;
  logic      [               N-1:0]                            crd_pend_q;
  logic      [               N-1:0][NUM_CLS-1:0][BUDGET_W-1:0] crd_budget_q;
  logic      [        BUDGET_W-1:0]                            up_req_delta_d;
  logic      [           CTR_W-1:0]                            ret_amount_d;

  function automatic logic [AddrW-1:0] grant_addr(
      input logic [MOD_W-1:0] im, input logic [SUB_W-1:0] out, input logic [CLS_W-1:0] cls);
    return AddrW'(32'(im) * GrantCtrs + 32'(out) * NUM_CLS + 32'(cls));
  endfunction

  function automatic logic [AddrW-1:0] idle_addr(input logic [MOD_W-1:0] im,
                                                 input logic [SUB_W-1:0] out);
    return AddrW'(IdleBase + 32'(im) * N + 32'(out));
  endfunction

  function automatic logic [BUDGET_W-1:0] top_up(input logic [CTR_W-1:0] req,
                                                 input logic [CTR_W-1:0] allow,
                                                 input logic [BUDGET_W-1:0] budget);
    logic [CTR_W-1:0] avail;
    logic [BUDGET_W-1:0] space;
    avail = req - allow;
    space = BudgetMax - budget;
    if (avail[CTR_W-1]) begin
      return '0;
    end
    return (avail < CTR_W'(space)) ? BUDGET_W'(avail) : space;
  endfunction

  // Clear the tables after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (32'(init_addr_q) == Depth - 1) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign busy_o = busy_q;

  // Share the table between requests and credits
  // Phase 1 reads for the request taken in phase 0, phase 0 reads for the
  // credit message of the next slot. Each result is written back one cycle
  // later, and a read that meets that write takes the written word.
  assign req_addr = (msg_ctr_i == RCTR_REQ || msg_ctr_i == RCTR_RET) ? grant_addr(
      msg_im_i, msg_out_i, msg_cls_i
  ) : idle_addr(
      msg_im_i, msg_out_i
  );

  always_comb begin
    if (tb_i.ph) begin
      ram_re    = !busy_q && msg_vld_i;
      ram_raddr = req_addr;
    end else begin
      ram_re    = !busy_q && crd_sel.vld;
      ram_raddr = crd_addr;
    end
    if (busy_q) begin
      ram_we    = 1'b1;
      ram_waddr = init_addr_q;
      ram_wdata = '0;
    end else if (!tb_i.ph) begin
      ram_we    = req_we;
      ram_waddr = req_waddr_q;
      ram_wdata = req_wdata;
    end else begin
      ram_we    = crd_we;
      ram_waddr = crd_waddr_q;
      ram_wdata = crd_wdata;
    end
  end

  msf_ram_1r1w #(
      .WIDTH(WordW),
      .DEPTH(Depth)
  ) u_table (
      .clk_i  (clk_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byp_q <= 1'b0;
    end else begin
      byp_q <= ram_re && ram_we && ram_raddr == ram_waddr;
    end
  end

  always_ff @(posedge clk_i) begin
    byp_word_q <= ram_wdata;
  end

  assign word = byp_q ? byp_word_q : ram_rdata;

  // Sample the park pending bit of the message's idle word
  // The bit is taken as it stands after this cycle: a park issued now sets
  // it, and the idle change handed over now clears it.
  always_comb begin
    logic [SRC_W-1:0] source;
    source = SRC_W'(32'(msg_im_i) * N + S_IDX);
    pend_next = park_pend_i[msg_im_i][N_W'(msg_out_i)];
    if (idle_vld_q && idle_im_q == msg_im_i && idle_out_q == msg_out_i) begin
      pend_next = 1'b0;
    end
    if (park_vld_i[N_W'(msg_out_i)] && park_src_i[N_W'(msg_out_i)] == source) begin
      pend_next = 1'b1;
    end
  end

  // Sample the message's budget as the output will hold it next cycle
  // The output updates budgets at the end of phase 1 with this lane's own
  // top-ups and its grant, so the same changes are applied to the sample.
  always_comb begin
    logic [SRC_W-1:0] source;
    source = SRC_W'(32'(msg_im_i) * N + S_IDX);
    budget_next = budget_i[msg_im_i][N_W'(msg_out_i)][msg_cls_i];
    for (int up = 0; up < 2; up++) begin
      if (up_vld_o[up] && up_im_o[up] == msg_im_i && up_out_o[up] == msg_out_i
          && up_cls_o[up] == msg_cls_i) begin
        budget_next = budget_next + up_delta_o[up];
      end
    end
    if (grant_vld_i[N_W'(msg_out_i)] && grant_src_i[N_W'(msg_out_i)] == source
        && grant_cls_i[N_W'(msg_out_i)] == msg_cls_i) begin
      budget_next = budget_next - 1'b1;
    end
  end

  // Take the request message into the execute stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_op_q    <= '0;
      req_waddr_q <= '0;
      req_pend_q  <= 1'b0;
      req_budget_q <= '0;
    end else if (tb_i.ph) begin
      req_pend_q   <= pend_next;
      req_budget_q <= budget_next;
      req_op_q.vld <= !busy_q && msg_vld_i;
      req_op_q.abs <= msg_abs_i;
      req_op_q.ctr <= msg_ctr_i;
      req_op_q.im  <= msg_im_i;
      req_op_q.out <= msg_out_i;
      req_op_q.cls <= msg_cls_i;
      req_op_q.val <= msg_val_i;
      req_waddr_q  <= req_addr;
    end else begin
      req_op_q.vld <= 1'b0;
    end
  end

  // Apply the request message in phase 0
  always_comb begin
    ctr_word_t                 cw;
    idle_word_t                iw;
    logic       [BUDGET_W-1:0] budget;
    logic       [   CTR_W-1:0] change;
    logic       [   CTR_W-1:0] holding;
    logic       [   CTR_W-1:0] parked;
    logic       [BUDGET_W-1:0] delta;

    cw          = word;
    iw          = word;
    budget      = req_budget_q;
    parked      = iw.park + CTR_W'(req_pend_q);
    holding     = parked - iw.used - iw.back;
    change      = '0;
    delta       = '0;
    req_err     = 1'b0;

    idle_vld_d  = 1'b0;
    idle_hold_d = 1'b0;

    unique case (req_op_q.ctr)
      RCTR_REQ: begin
        if (req_op_q.abs) begin
          req_err = (req_op_q.val - cw.allow) >= CTR_W'(1 << (CTR_W - 1));
          cw.req  = req_op_q.val;
        end else begin
          cw.req = cw.req + req_op_q.val;
        end
        delta    = top_up(cw.req, cw.allow, budget);
        cw.allow = cw.allow + CTR_W'(delta);
        req_wdata = cw;
      end
      RCTR_RET: begin
        // Bound a return by the output's outstanding count, which never wraps
        change = req_op_q.abs ? req_op_q.val - cw.ret : req_op_q.val;
        req_err = change > CTR_W'(outstanding_i[req_op_q.out]);
        cw.ret = cw.ret + change;
        req_wdata = cw;
      end
      RCTR_IUSE, RCTR_IRET: begin
        if (req_op_q.ctr == RCTR_IUSE) begin
          change  = req_op_q.abs ? req_op_q.val - iw.used : req_op_q.val;
          iw.used = iw.used + change;
        end else begin
          change  = req_op_q.abs ? req_op_q.val - iw.back : req_op_q.val;
          iw.back = iw.back + change;
        end
        req_err     = change > holding;
        iw.park     = parked;
        idle_vld_d  = req_op_q.vld && !req_err;
        idle_hold_d = holding != change;
        req_wdata   = iw;
      end
      default: begin
        req_wdata = cw;
      end
    endcase

    req_we = req_op_q.vld && !req_err;

    up_req_delta_d = delta;
    ret_amount_d = change;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_req_vld_q   <= 1'b0;
      up_req_out_q   <= '0;
      up_req_cls_q   <= '0;
      up_req_im_q    <= '0;
      up_req_delta_q <= '0;
      ret_vld_q      <= 1'b0;
      ret_out_q      <= '0;
      ret_amount_q   <= '0;
      range_err_q    <= 1'b0;
      idle_vld_q     <= 1'b0;
      idle_out_q     <= '0;
      idle_im_q      <= '0;
      idle_hold_q    <= 1'b0;
    end else if (!tb_i.ph) begin
      up_req_vld_q   <= req_we && req_op_q.ctr == RCTR_REQ && up_req_delta_d != '0;
      up_req_out_q   <= req_op_q.out;
      up_req_cls_q   <= req_op_q.cls;
      up_req_im_q    <= req_op_q.im;
      up_req_delta_q <= up_req_delta_d;
      ret_vld_q      <= req_we && (req_op_q.ctr == RCTR_RET || req_op_q.ctr == RCTR_IRET);
      ret_out_q      <= req_op_q.out;
      ret_amount_q   <= ret_amount_d;
      range_err_q    <= req_op_q.vld && req_err;
      idle_vld_q     <= idle_vld_d;
      idle_out_q     <= req_op_q.out;
      idle_im_q      <= req_op_q.im;
      idle_hold_q    <= idle_hold_d;
    end else begin
      up_req_vld_q <= 1'b0;
      ret_vld_q    <= 1'b0;
      range_err_q  <= 1'b0;
      idle_vld_q   <= 1'b0;
    end
  end

  assign ret_vld_o = ret_vld_q;
  assign ret_out_o = ret_out_q;
  assign ret_amount_o = ret_amount_q;
  assign range_err_o = range_err_q;

  // Hand idle changes to the output in phase 1
  // The output clears its park pending bit only at the end of phase 1,
  // while the table already holds the park, so a credit message built from
  // the same idle word in that cycle must not add the pending park again.
  assign idle_vld_o = idle_vld_q;
  assign idle_out_o = idle_out_q;
  assign idle_im_o = idle_im_q;
  assign idle_hold_o = idle_hold_q;
  assign idle_written = idle_vld_q && idle_im_q == MOD_W'(crd_op_q.im)
                        && idle_out_q == SUB_W'(32'(crd_op_q.ctr) - GrantCtrs);

  // Take the budgets and park pending bits of the port's IM in phase 0
  // Both change only at the end of phase 1, so the copies match the values
  // in force when the credit message is built in phase 1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_budget_q <= '0;
      crd_pend_q   <= '0;
    end else if (!tb_i.ph) begin
      crd_budget_q <= budget_i[crd_im];
      crd_pend_q   <= park_pend_i[crd_im];
    end
  end

  // Choose the credit message of the next slot in phase 0
  // Every resync_interval-th visit to a port carries the absolute value of
  // the next counter in turn, whether or not anything changed.
  // Register the port's IM in phase 1 for phase 0 of the next slot, so that
  // the pick does not start from the time base
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_im_q <= '0;
    end else if (tb_i.ph) begin
      crd_im_q <= om_idx_i[K_W-1:0] - tb_i.slot[K_W-1:0] - K_W'(2);
    end
  end

  assign crd_im = crd_im_q;
  assign port_dirty = dirty_q[crd_im];

  always_comb begin
    rr_pick = '0;
    rr_any  = 1'b0;
    for (int x = NumCtrs - 1; x >= 0; x--) begin
      if (port_dirty[x] && CtrIdxW'(x) >= rr_ptr_q[crd_im]) begin
        rr_pick = CtrIdxW'(x);
        rr_any  = 1'b1;
      end
    end
    if (!rr_any) begin
      for (int x = NumCtrs - 1; x >= 0; x--) begin
        if (port_dirty[x]) begin
          rr_pick = CtrIdxW'(x);
          rr_any  = 1'b1;
        end
      end
    end
  end

  always_comb begin
    crd_sel.im = crd_im;
    if (count_q[crd_im] == '0) begin
      crd_sel.vld = 1'b1;
      crd_sel.abs = 1'b1;
      crd_sel.ctr = abs_ptr_q[crd_im];
    end else begin
      crd_sel.vld = rr_any;
      crd_sel.abs = 1'b0;
      crd_sel.ctr = rr_pick;
    end
    if (32'(crd_sel.ctr) < GrantCtrs) begin
      crd_addr = AddrW'(32'(crd_im) * GrantCtrs + 32'(crd_sel.ctr));
    end else begin
      crd_addr = AddrW'(IdleBase + 32'(crd_im) * N + 32'(crd_sel.ctr) - GrantCtrs);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      abs_ptr_q   <= '0;
      rr_ptr_q    <= '0;
      crd_op_q    <= '0;
      crd_waddr_q <= '0;
    end else if (!tb_i.ph) begin
      crd_op_q     <= crd_sel;
      crd_op_q.vld <= !busy_q && crd_sel.vld;
      crd_waddr_q  <= crd_addr;
      if (!busy_q) begin
        if (count_q[crd_im] == '0) begin
          count_q[crd_im]   <= (resync_interval_i == '0) ? '0 : resync_interval_i - 1'b1;
          abs_ptr_q[crd_im] <= (abs_ptr_q[crd_im] == LastCtr) ? '0 : abs_ptr_q[crd_im] + 1'b1;
        end else begin
          count_q[crd_im] <= count_q[crd_im] - 1'b1;
          if (rr_any) begin
            rr_ptr_q[crd_im] <= (rr_pick == LastCtr) ? '0 : rr_pick + 1'b1;
          end
        end
      end
    end else begin
      crd_op_q.vld <= 1'b0;
    end
  end

  // Build the credit message in phase 1
  always_comb begin
    ctr_word_t                 cw;
    idle_word_t                iw;
    logic       [   SUB_W-1:0] out;
    logic       [   CLS_W-1:0] cls;
    logic       [BUDGET_W-1:0] budget;
    logic       [   CTR_W-1:0] value;
    logic       [   CTR_W-1:0] last_sent;

    cw = word;
    iw = word;
    out = '0;
    cls = '0;
    up_crd_delta = '0;
    if (32'(crd_op_q.ctr) < GrantCtrs) begin
      out    = SUB_W'(crd_op_q.ctr >> 2);
      cls    = CLS_W'(crd_op_q.ctr);
      budget = crd_budget_q[out][cls];
      if (up_req_vld_q && up_req_im_q == MOD_W'(crd_op_q.im) && up_req_out_q == out
          && up_req_cls_q == cls) begin
        budget = budget + up_req_delta_q;
      end
      value        = cw.allow - CTR_W'(budget);
      last_sent    = cw.sent;
      up_crd_delta = top_up(cw.req, cw.allow, budget);
      cw.allow     = cw.allow + CTR_W'(up_crd_delta);
      cw.sent      = value;
      crd_wdata    = cw;
    end else begin
      out       = SUB_W'(32'(crd_op_q.ctr) - GrantCtrs);
      budget    = '0;
      value     = iw.park + CTR_W'(crd_pend_q[N_W'(out)] && !idle_written);
      last_sent = iw.sent;
      iw.sent   = value;
      crd_wdata = iw;
    end

    crd_we           = crd_op_q.vld;
    up_crd_vld       = crd_op_q.vld && up_crd_delta != '0;

    crd_body         = '0;
    crd_body.vld     = 1'b1;
    crd_body.abs     = crd_op_q.abs;
    crd_body.ctr     = (32'(crd_op_q.ctr) < GrantCtrs) ? CCTR_GRANT : CCTR_PARK;
    crd_body.dst     = PORT_W'(32'(crd_op_q.im) * N + S_IDX);
    crd_body.out     = (PORT_W'(om_idx_i) << N_W) | PORT_W'(out);
    crd_body.cls     = cls;
    crd_body.val     = crd_op_q.abs ? value : value - last_sent;
    crd_body.starved = MAX_K'(starved_i);
  end

  msf_secded_enc #(
      .DATA_W(CRD_BODY_W)
  ) u_crd_enc (
      .data_i(crd_body),
      .cw_o  (crd_cw)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q <= '0;
    end else if (tb_i.ph) begin
      crd_q <= crd_op_q.vld ? crd_msg_t'(crd_cw) : '0;
    end
  end

  assign crd_o = crd_q;

  // Mark counters changed by grants and parks
  always_comb begin
    for (int im = 0; im < K; im++) begin
      dirty_set[im] = '0;
    end
    for (int d = 0; d < N; d++) begin
      if (grant_vld_i[d] && 32'(grant_src_i[d][N_W-1:0]) == S_IDX) begin
        dirty_set[K_W'(grant_src_i[d]>>N_W)][d*NUM_CLS+32'(grant_cls_i[d])] = 1'b1;
      end
      if (park_vld_i[d] && 32'(park_src_i[d][N_W-1:0]) == S_IDX) begin
        dirty_set[K_W'(park_src_i[d]>>N_W)][GrantCtrs+d] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int im = 0; im < K; im++) begin
      dirty_next[im] = dirty_q[im];
      if (tb_i.ph && crd_op_q.vld && 32'(crd_op_q.im) == im) begin
        dirty_next[im][crd_op_q.ctr] = 1'b0;
      end
      dirty_next[im] = dirty_next[im] | dirty_set[im];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= '0;
    end else begin
      dirty_q <= dirty_next;
    end
  end

  // Hand top-ups to the outputs in phase 1
  assign up_vld_o[0] = up_req_vld_q;
  assign up_out_o[0] = up_req_out_q;
  assign up_cls_o[0] = up_req_cls_q;
  assign up_im_o[0] = up_req_im_q;
  assign up_delta_o[0] = up_req_delta_q;
  assign up_vld_o[1] = tb_i.ph && up_crd_vld;
  assign up_out_o[1] = (32'(crd_op_q.ctr) < GrantCtrs) ? SUB_W'(crd_op_q.ctr >> 2) : '0;
  assign up_cls_o[1] = CLS_W'(crd_op_q.ctr);
  assign up_im_o[1] = MOD_W'(crd_op_q.im);
  assign up_delta_o[1] = up_crd_delta;

`ifndef SYNTHESIS
  // Check the clear fits the fabric's reset hold
  initial begin
    assert (Depth <= INIT_CYCLES)
    else $fatal(1, "msf_credit_lane: table clear longer than INIT_CYCLES");
  end

  a_budget_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_op_q.vld |-> req_budget_q == budget_i[req_op_q.im][req_op_q.out][req_op_q.cls])
  else $error("msf_credit_lane: sampled budget differs from the output's");

  a_pend_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_op_q.vld |-> req_pend_q == park_pend_i[req_op_q.im][N_W'(req_op_q.out)])
  else $error("msf_credit_lane: sampled park pending bit differs from the output's");

  a_budget_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    up_vld_o[0] && up_vld_o[1] && up_im_o[0] == up_im_o[1] && up_out_o[0] == up_out_o[1]
      && up_cls_o[0] == up_cls_o[1]
      |-> 32'(budget_i[up_im_o[0]][up_out_o[0]][up_cls_o[0]]) + 32'(up_delta_o[0])
          + 32'(up_delta_o[1]) <= 32'(BudgetMax))
  else $error("msf_credit_lane: budget top-up overflows");

  a_one_write_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !busy_q |-> !(req_we && tb_i.ph) && !(crd_we && !tb_i.ph))
  else $error("msf_credit_lane: table write in the wrong phase");

  a_req_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_op_q.vld |-> !tb_i.ph)
  else $error("msf_credit_lane: request executes in phase 1");

  a_crd_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) crd_op_q.vld |-> tb_i.ph)
  else $error("msf_credit_lane: credit message executes in phase 0");

  a_crd_im :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_q && !tb_i.ph |-> crd_im == om_idx_i[K_W-1:0] - tb_i.slot[K_W-1:0] - 1'b1)
  else $error("msf_credit_lane: credit pick for the wrong IM");
`endif

endmodule
