// Counter store and credit words of one port lane

module msf_credit_lane
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG         = CFG_64,
    parameter  type         crd_word_t  = msf_pkg::crd_word_t,
    parameter  int unsigned S_IDX       = 0,
    parameter  int unsigned BUDGET_W    = 4,
    parameter  bit          APPLY_SPLIT = 1'b1,
    localparam int unsigned N           = CFG.n,
    localparam int unsigned K           = CFG.k,
    localparam int unsigned OUT_W       = 9,
    localparam int unsigned REQ_GROUPS  = RGRP_NUM - 1,
    localparam int unsigned CRD_GROUPS  = CGRP_NUM - 1,
    localparam int unsigned ENTRIES     = CRD_GROUPS * (N > ABS_VALS ? 2 : 1),
    localparam int unsigned ENTRY_W     = $clog2(ENTRIES),
    localparam int unsigned GRP_W       = $clog2(CRD_GROUPS)
) (
    input  logic                                                                 clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic       [     MOD_W-1:0]                                          om_idx_i,
    input  tb_t                                                                  tb_i,
    input  logic                                                                 abs_frame_i,
    input  logic       [         K-1:0][      N-1:0][ NUM_CLS-1:0][BUDGET_W-1:0] budget_i,
    input  logic       [         K-1:0][      N-1:0]                             park_pend_i,
    input  logic       [         K-1:0][      N-1:0]                             hold_i,
    // Store row, allowances and hold bits, to the applies
    output logic       [REQ_GROUPS-1:0][      N-1:0][   CTR_W-1:0]               row_o,
    output logic       [   NUM_CLS-1:0][      N-1:0][   CTR_W-1:0]               allow0_o,
    output logic       [   NUM_CLS-1:0][      N-1:0][   CTR_W-1:0]               allow1_o,
    output logic       [         N-1:0]                                          hold_o,
    // Results of the applies
    input  logic                                                                 row1_vld_i,
    input  logic       [REQ_GROUPS-1:0][      N-1:0][   CTR_W-1:0]               row1_i,
    input  logic       [         N-1:0][  OUT_W-1:0]                             ret0_i,
    input  logic       [         N-1:0][  OUT_W-1:0]                             ret1_i,
    input  logic       [         N-1:0]                                          hold_clr0_i,
    input  logic       [         N-1:0]                                          hold_clr1_i,
    input  logic                                                                 err0_i,
    input  logic                                                                 err1_i,
    // Snapshot, to the word build
    output logic       [CRD_GROUPS-1:0][      N-1:0][   CTR_W-1:0]               snap_base_o,
    output logic       [CRD_GROUPS-1:0][      N-1:0][   CTR_W-1:0]               snap_sent_o,
    output logic       [         N-1:0][NUM_CLS-1:0][BUDGET_W-1:0]               snap_budget_o,
    output logic       [         N-1:0]                                          snap_pend_o,
    output logic       [    PORT_W-1:0]                                          snap_dst_o,
    output logic       [   ENTRY_W-1:0]                                          snap_entry_o,
    output logic       [     GRP_W-1:0]                                          snap_ptr_o,
    // Words and write-back of the word build
    input  crd_wbody_t                                                           word0_i,
    input  crd_wbody_t                                                           word1_i,
    input  logic       [CRD_GROUPS-1:0][      N-1:0][   CTR_W-1:0]               value_i,
    input  logic       [CRD_GROUPS-1:0][      N-1:0][   CTR_W-1:0]               sent_i,
    input  logic       [     GRP_W-1:0]                                          ptr_i,
    // Outputs
    output logic                                                                 fold_vld_o,
    output logic       [     MOD_W-1:0]                                          fold_im_o,
    output logic                                                                 topup_vld_o,
    output logic       [     MOD_W-1:0]                                          topup_im_o,
    output logic       [         N-1:0][NUM_CLS-1:0][BUDGET_W-1:0]               topup_o,
    output logic       [     MOD_W-1:0]                                          hold_im_o,
    output logic       [         N-1:0]                                          hold_clr_o,
    output logic       [         N-1:0][  OUT_W-1:0]                             ret_o,
    output logic                                                                 range_err_o,
    output logic                                                                 busy_o,
    output crd_word_t                                                            crd_o
);

  localparam int unsigned K_W = (K > 1) ? $clog2(K) : 1;
  localparam logic [BUDGET_W-1:0] BudgetMax = '1;
  localparam int unsigned ApplySlots = APPLY_SPLIT ? 2 : 1;

  // Only at k = 2 can a store read meet the row held in its write register
  localparam bit Forward = K <= 2;

  // Request store word: the port's counter copies, group code - 1 first index
  typedef logic [REQ_GROUPS-1:0][N-1:0][CTR_W-1:0] req_row_t;

  // Credit store word: allowance or parked count, and the value last sent
  typedef struct packed {
    logic [CRD_GROUPS-1:0][N-1:0][CTR_W-1:0] base;
    logic [CRD_GROUPS-1:0][N-1:0][CTR_W-1:0] sent;
  } crd_row_t;

  localparam int unsigned ReqRowW = $bits(req_row_t);
  localparam int unsigned CrdRowW = $bits(crd_row_t);

  logic                                                   busy_q;
  logic     [       MOD_W-1:0]                            om_idx_unused;
  logic     [         K_W-1:0]                            init_addr_q;

  // Store ports
  logic                                                   req_re;
  logic     [         K_W-1:0]                            req_raddr;
  req_row_t                                               req_rdata;
  logic                                                   req_we;
  logic     [         K_W-1:0]                            req_waddr;
  req_row_t                                               req_wdata;
  logic                                                   crd_re;
  logic     [         K_W-1:0]                            crd_raddr;
  crd_row_t                                               crd_rdata;
  logic                                                   crd_we;
  logic     [         K_W-1:0]                            crd_waddr;
  crd_row_t                                               crd_wdata;
  logic                                                   crd_rd_ok_q;
  req_row_t                                               req_row_rd;
  crd_row_t                                               crd_row_rd;

  // Store write registers
  logic                                                   req_load;
  logic                                                   req_we_q;
  logic     [         K_W-1:0]                            req_waddr_q;
  req_row_t                                               req_wdata_q;
  logic                                                   crd_load;
  logic                                                   crd_we_q;
  logic     [         K_W-1:0]                            crd_waddr_q;
  crd_row_t                                               crd_wdata_next;
  crd_row_t                                               crd_wdata_q;

  // Schedule of the lane
  logic     [         K_W-1:0]                            slot_next;
  logic     [         K_W-1:0]                            in_im_q;
  logic     [         K_W-1:0]                            in_im_prev_q;
  logic     [         K_W-1:0]                            snap_im_q;
  logic     [         K_W-1:0]                            next_snap_im_q;
  logic     [         K_W-1:0]                            crd_wb_im_q;

  // Request pipeline
  logic     [     NUM_CLS-1:0][      N-1:0][   CTR_W-1:0] allow_q;
  logic     [     NUM_CLS-1:0][      N-1:0][   CTR_W-1:0] allow_rd;
  logic     [         K_W-1:0]                            done_im_q;

  // Credit pipeline
  logic     [           K-1:0][ENTRY_W-1:0]               entry_q;
  logic     [           K-1:0][  GRP_W-1:0]               ptr_q;
  logic                                                   ph_q;
  logic     [PLANE_WORD_W-1:0]                            word0_cw;
  logic     [PLANE_WORD_W-1:0]                            word1_cw;
  logic     [PLANE_WORD_W-1:0]                            crd_q;
  logic                                                   built_q;
  logic                                                   crd_wb_q;
  logic                                                   topup_vld_q;
  logic     [         K_W-1:0]                            topup_im_q;
  logic     [           N-1:0][NUM_CLS-1:0][BUDGET_W-1:0] topup_q;
  logic     [           N-1:0][NUM_CLS-1:0][BUDGET_W-1:0] budget_q;
  logic     [           N-1:0][NUM_CLS-1:0][BUDGET_W-1:0] topup;
  logic     [     NUM_CLS-1:0][      N-1:0][   CTR_W-1:0] allow_next;
  logic     [     NUM_CLS-1:0][      N-1:0][   CTR_W-1:0] allow_wb;

  // Clear both stores after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (32'(init_addr_q) == K - 1) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign busy_o        = busy_q;

  // Only the low bits of the OM number count in builds with fewer OMs
  assign om_idx_unused = om_idx_i;

  // Follow the meetings of the lane
  // Words that arrive in slot Y come from IM (j - Y + LANE_LAT) mod k, and
  // the words built in slot Y go to IM (j - Y - 1) mod k in slot Y + 1. The
  // rows are registered one cycle ahead from the next cycle's slot. Their
  // reset value is wrong only in the first cycle after reset, which indexes
  // nothing but reset flops and reads that the store clear masks.
  assign slot_next     = tb_i.slot[K_W-1:0] + K_W'(tb_i.ph);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_im_q        <= '0;
      in_im_prev_q   <= '0;
      snap_im_q      <= '0;
      next_snap_im_q <= '0;
    end else begin
      in_im_q        <= om_idx_i[K_W-1:0] - slot_next + K_W'(LANE_LAT);
      in_im_prev_q   <= om_idx_i[K_W-1:0] - slot_next + K_W'(LANE_LAT + 1);
      snap_im_q      <= om_idx_i[K_W-1:0] - slot_next - 1'b1;
      next_snap_im_q <= om_idx_i[K_W-1:0] - slot_next - K_W'(2);
    end
  end

  // Keep the credit row written back in the next phase 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_wb_im_q <= '0;
    end else if (tb_i.ph) begin
      crd_wb_im_q <= snap_im_q;
    end
  end

  // Follow the row whose word results leave the applies
  // Word 0 of slot Y leaves in phase 1 of slot Y + ApplySlots and word 1 in
  // phase 0 of the slot after, when the row is also written back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_im_q <= '0;
    end else begin
      done_im_q <= om_idx_i[K_W-1:0] - slot_next + K_W'(LANE_LAT + ApplySlots) + K_W'(tb_i.ph);
    end
  end

  // Register the write-backs ahead of the stores
  // Every store pin is driven from a flop of the lane, because the macro
  // clock arrives late after clock tree synthesis and a pin fed from a port
  // misses hold. The write-backs therefore reach the stores in phase 1, a
  // cycle after the applies and the word build hand them over.
  assign req_load = !busy_q && !tb_i.ph && row1_vld_i;
  assign crd_load = !busy_q && !tb_i.ph && crd_wb_q;

  always_comb begin
    for (int g = 0; g < CRD_GROUPS; g++) begin
      crd_wdata_next.base[g] = (g < NUM_CLS) ? allow_wb[g%NUM_CLS] : value_i[g];
    end
    crd_wdata_next.sent = sent_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_we_q    <= 1'b0;
      req_waddr_q <= '0;
      crd_we_q    <= 1'b0;
      crd_waddr_q <= '0;
    end else begin
      req_we_q    <= req_load;
      req_waddr_q <= done_im_q;
      crd_we_q    <= crd_load;
      crd_waddr_q <= crd_wb_im_q;
    end
  end

  // Keep the write data without reset, like the store rows it feeds
  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_wdata_q <= row1_i;
    end
    if (crd_load) begin
      crd_wdata_q <= crd_wdata_next;
    end
  end

  // Share the store ports by phase
  // Phase 0: credit store reads the allowances of the arriving port, request
  // store reads the snapshot's requested copies. Phase 1: request store
  // reads the arriving port's copies, credit store reads the next snapshot,
  // and both take their registered write-backs. The clear writes straight
  // from its counter and masks the write registers, which stay empty then.
  always_comb begin
    crd_re    = 1'b1;
    req_re    = 1'b1;
    crd_raddr = ph_q ? next_snap_im_q : in_im_q;
    req_raddr = ph_q ? in_im_q : snap_im_q;
    req_we    = busy_q || req_we_q;
    req_waddr = busy_q ? init_addr_q : req_waddr_q;
    req_wdata = busy_q ? '0 : req_wdata_q;
    crd_we    = busy_q || crd_we_q;
    crd_waddr = busy_q ? init_addr_q : crd_waddr_q;
    crd_wdata = busy_q ? '0 : crd_wdata_q;
  end

  msf_ram_1r1w #(
      .WIDTH     (ReqRowW),
      .DEPTH     (K),
      .WDATA_FALL(1'b1),
      .WADDR_FALL(1'b1),
      .WEN_FALL  (1'b1)
  ) u_req_store (
      .clk_i  (clk_i),
      .re_i   (req_re),
      .raddr_i(req_raddr),
      .rdata_o(req_rdata),
      .we_i   (req_we),
      .waddr_i(req_waddr),
      .wdata_i(req_wdata)
  );

  msf_ram_1r1w #(
      .WIDTH     (CrdRowW),
      .DEPTH     (K),
      .WDATA_FALL(1'b1),
      .WADDR_FALL(1'b1),
      .WEN_FALL  (1'b1)
  ) u_crd_store (
      .clk_i  (clk_i),
      .re_i   (crd_re),
      .raddr_i(crd_raddr),
      .rdata_o(crd_rdata),
      .we_i   (crd_we),
      .waddr_i(crd_waddr),
      .wdata_i(crd_wdata)
  );

  // A read during the clear returns a row that the clear zeroes
  // The request rows are zeroed in the applies and need no flag here. The
  // top-up reads one only after the clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_rd_ok_q <= 1'b0;
    end else begin
      crd_rd_ok_q <= !busy_q;
    end
  end

  // Forward a row still in its write register to the read that meets it
  if (Forward) begin : g_forward
    logic req_hit_q;
    logic crd_hit_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_hit_q <= 1'b0;
        crd_hit_q <= 1'b0;
      end else begin
        req_hit_q <= req_we_q && req_raddr == req_waddr_q;
        crd_hit_q <= crd_we_q && crd_raddr == crd_waddr_q;
      end
    end

    assign req_row_rd = req_hit_q ? req_wdata_q : req_rdata;
    assign crd_row_rd = crd_hit_q ? crd_wdata_q : crd_rdata;
  end else begin : g_direct
    assign req_row_rd = req_rdata;
    assign crd_row_rd = crd_rdata;
  end

  // Take the allowances for the requested range check
  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      allow_rd[c] = crd_rd_ok_q ? crd_row_rd.base[c] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allow_q <= '0;
    end else if (tb_i.ph) begin
      allow_q <= allow_rd;
    end
  end

  // Hand the row to the applies
  // Word 0 of slot Y starts in phase 0 of slot Y + 1 on the row read in
  // phase 1 of slot Y. Word 1 starts when word 0 is done, in phase 1 of
  // slot Y + 1, or in phase 0 of slot Y + 2 when each field takes a cycle.
  // Each word loads the allowances of its groups one cycle before it starts.
  always_comb begin
    for (int d = 0; d < N; d++) begin
      hold_o[d] = hold_i[in_im_prev_q][d];
    end
  end

  assign row_o       = req_row_rd;
  assign allow0_o    = allow_rd;
  assign allow1_o    = allow_q;

  // Hand returns, idle uses and range errors to the outputs
  assign ret_o       = tb_i.ph ? ret0_i : ret1_i;
  assign hold_clr_o  = tb_i.ph ? hold_clr0_i : hold_clr1_i;
  assign hold_im_o   = MOD_W'(done_im_q);
  assign range_err_o = tb_i.ph ? err0_i : err1_i;

  // Take the snapshot in phase 0
  // The row was read in phase 1 of the slot before, and no write reaches it
  // in between. Budgets and park flags change only at the end of phase 1, so
  // the snapshot is the state of this whole cycle.
  assign snap_base_o = crd_rd_ok_q ? crd_row_rd.base : '0;
  assign snap_sent_o = crd_rd_ok_q ? crd_row_rd.sent : '0;

  always_comb begin
    for (int d = 0; d < N; d++) begin
      snap_budget_o[d] = budget_i[snap_im_q][d];
      snap_pend_o[d]   = park_pend_i[snap_im_q][d];
    end
  end

  assign snap_dst_o   = PORT_W'(32'(snap_im_q) * N + S_IDX);
  assign snap_entry_o = entry_q[snap_im_q];
  assign snap_ptr_o   = ptr_q[snap_im_q];

  // Take the budgets for the top-up in phase 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
      built_q  <= 1'b0;
      crd_wb_q <= 1'b0;
    end else if (!tb_i.ph) begin
      budget_q <= snap_budget_o;
      built_q  <= !busy_q;
      crd_wb_q <= 1'b0;
    end else begin
      built_q  <= 1'b0;
      crd_wb_q <= built_q;
    end
  end

  // Advance the rotation in phase 1 and keep the pointer in phase 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      ptr_q   <= '0;
    end else if (tb_i.ph) begin
      if (abs_frame_i) begin
        entry_q[snap_im_q] <= (32'(entry_q[snap_im_q]) == ENTRIES - 1) ? '0
                            : entry_q[snap_im_q] + 1'b1;
      end
    end else begin
      ptr_q[crd_wb_im_q] <= ptr_i;
    end
  end

  // Top up the budgets in phase 1 from the requested copies
  // The copies come from the request store one cycle after the snapshot, so
  // they can miss the latest requests, which only delays the top-up.
  always_comb begin
    req_row_t requested;
    requested = req_row_rd;
    for (int d = 0; d < N; d++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        logic [CTR_W-1:0] waiting;
        logic [BUDGET_W-1:0] room;
        waiting = requested[c][d] - (value_i[c][d] + CTR_W'(budget_q[d][c]));
        room = BudgetMax - budget_q[d][c];
        if (!built_q || waiting[CTR_W-1]) begin
          topup[d][c] = '0;
        end else if (waiting < CTR_W'(room)) begin
          topup[d][c] = BUDGET_W'(waiting);
        end else begin
          topup[d][c] = room;
        end
        allow_next[c][d] = value_i[c][d] + CTR_W'(budget_q[d][c]) + CTR_W'(topup[d][c]);
        allow_wb[c][d]   = value_i[c][d] + CTR_W'(budget_q[d][c]) + CTR_W'(topup_q[d][c]);
      end
    end
  end

  // Fold the pending parks now and hand the top-ups over in the next cycle
  // The output applies the top-ups at the end of phase 0, when no grant can
  // meet them, and nothing reads this port's budgets again before its next
  // snapshot. The build flag is set only in phase 1, so it drives the fold
  // valid straight from its flop.
  assign fold_vld_o = built_q;
  assign fold_im_o  = MOD_W'(snap_im_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      topup_vld_q <= 1'b0;
      topup_im_q  <= '0;
      topup_q     <= '0;
    end else begin
      topup_vld_q <= built_q && tb_i.ph;
      topup_im_q  <= snap_im_q;
      topup_q     <= topup;
    end
  end

  assign topup_vld_o = topup_vld_q;
  assign topup_im_o  = MOD_W'(topup_im_q);
  assign topup_o     = topup_q;

  // Encode both words and register the one of the phase, check bits inverted
  // The select is a local copy of the phase, because the phase input fans
  // out to every bit of the lane. The time base leaves reset in phase 0, so
  // the copy's reset value is exact.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ph_q <= 1'b0;
    end else begin
      ph_q <= !tb_i.ph;
    end
  end

  msf_secded_enc #(
      .DATA_W(PLANE_BODY_W)
  ) u_enc0 (
      .data_i(word0_i),
      .cw_o  (word0_cw)
  );

  msf_secded_enc #(
      .DATA_W(PLANE_BODY_W)
  ) u_enc1 (
      .data_i(word1_i),
      .cw_o  (word1_cw)
  );

  // Drive the lane from a register
  // The lane leaves the block from a flop, so each word reaches the plane one
  // cycle after the build hands it over, word 0 in phase 1 of the meeting
  // and word 1 in phase 0 of the slot after. The Clos core takes one cycle
  // less on the credit lanes, so the words still reach the ports two slots
  // after the meeting. The reset value is the word of an all-zero body.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q <= PLANE_WORD_W'({PLANE_CHK_W{1'b1}});
    end else begin
      crd_q <= (ph_q ? word1_cw : word0_cw) ^ PLANE_WORD_W'({PLANE_CHK_W{1'b1}});
    end
  end

  assign crd_o = crd_word_t'(crd_q);

`ifndef SYNTHESIS
  function automatic logic negative(input logic [CTR_W-1:0] difference);
    return difference[CTR_W-1];
  endfunction

  initial begin
    assert (K <= INIT_CYCLES)
    else $fatal(1, "msf_credit_lane: store clear longer than INIT_CYCLES");
  end

  for (genvar d = 0; d < N; d++) begin : g_chk
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
      // Granted never passes requested once the top-up is written
      a_granted_within_requested :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        built_q && tb_i.ph && topup[d][c] != '0
          |-> !negative(
          req_row_rd[c][d] - allow_next[c][d]
      ))
      else $error("msf_credit_lane: allowance above requested, output %0d class %0d", d, c);

      a_budget_room :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        built_q && tb_i.ph |-> 32'(budget_q[d][c]) + 32'(topup[d][c]) <= 32'(BudgetMax))
      else $error("msf_credit_lane: budget top-up overflows");
    end

    // A GRANT or PARK delta never exceeds the pending change
    for (genvar g = 0; g < CRD_GROUPS; g++) begin : g_grp
      a_delta_within_change :
      assert property (@(posedge clk_i) disable iff (!rst_ni) crd_wb_q && !tb_i.ph |-> !negative(
          value_i[g][d] - sent_i[g][d]
      ))
      else $error("msf_credit_lane: group %0d output %0d sent beyond its change", g, d);
    end
  end

  // The registered rows follow the schedule from the second cycle on
  a_rows_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> snap_im_q == om_idx_i[K_W-1:0] - tb_i.slot[K_W-1:0] - 1'b1 &&
      in_im_q == om_idx_i[K_W-1:0] - tb_i.slot[K_W-1:0] + K_W'(LANE_LAT) &&
      in_im_prev_q == in_im_q + 1'b1 && next_snap_im_q == snap_im_q - 1'b1)
  else $error("msf_credit_lane: store rows out of step with the time base");

  // Track the rows read for the applies until they are written back
  // A row read during the clear counts too, because word 1 of its slot can
  // arrive after the clear and is then written back on a zero row.
  logic [ApplySlots:0][K_W-1:0] flight_im_q;
  logic [ApplySlots:0]          flight_vld_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_im_q  <= '0;
      flight_vld_q <= '0;
    end else if (tb_i.ph) begin
      flight_im_q  <= {flight_im_q[ApplySlots-1:0], req_raddr};
      flight_vld_q <= {flight_vld_q[ApplySlots-1:0], 1'b1};
    end
  end

  // The write-back goes to the row read ApplySlots + 1 slots before
  a_write_back_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !busy_q && req_we_q |-> flight_vld_q[ApplySlots] && req_waddr_q == flight_im_q[ApplySlots])
  else $error("msf_credit_lane: request row written back to IM %0d", req_waddr_q);

  for (genvar i = 0; i <= ApplySlots; i++) begin : g_flight
    // No row is read again while its words are still being applied
    if (i < ApplySlots) begin : g_row
      a_row_read_in_flight :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        tb_i.ph && !busy_q && flight_vld_q[i] |-> req_raddr != flight_im_q[i])
      else $error("msf_credit_lane: row of IM %0d read before its write-back", req_raddr);
    end

    // No hold bit is read while a clear for it is still on its way
    if (i > 0) begin : g_hold
      a_hold_read_in_flight :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !tb_i.ph && !busy_q && flight_vld_q[i] |-> in_im_prev_q != flight_im_q[i])
      else $error("msf_credit_lane: hold bits of IM %0d read before their clear", in_im_prev_q);
    end
  end

  a_store_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q |-> !row1_vld_i && !topup_vld_o && !crd_wb_q)
  else $error("msf_credit_lane: store used while it clears");

  // The top-up's request row is read after the clear
  a_topup_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) built_q && tb_i.ph |-> $past(!busy_q))
  else $error("msf_credit_lane: top-up on a request row read during the clear");

  a_built_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) built_q |-> tb_i.ph)
  else $error("msf_credit_lane: build flag set in phase 0");

  a_phase_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ph_q == tb_i.ph)
  else $error("msf_credit_lane: phase copy out of step");

  a_write_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !busy_q |-> !(req_we && !tb_i.ph) && !(crd_we && !tb_i.ph))
  else $error("msf_credit_lane: store write in phase 0");

  // Above k = 2 no read meets a row in a write register
  if (!Forward) begin : g_no_meet
    a_req_no_meet :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_we_q |-> req_raddr != req_waddr_q)
    else $error("msf_credit_lane: request row %0d read while in its write register", req_raddr);

    a_crd_no_meet :
    assert property (@(posedge clk_i) disable iff (!rst_ni) crd_we_q |-> crd_raddr != crd_waddr_q)
    else $error("msf_credit_lane: credit row %0d read while in its write register", crd_raddr);
  end

  // Mirror both stores with the write-backs taken when they are handed over
  // Every row read after the clear must equal its mirror at the read, so
  // the registered write is invisible to the readers at every k.
  req_row_t req_mirror   [K];
  crd_row_t crd_mirror   [K];
  req_row_t req_expect_q;
  crd_row_t crd_expect_q;
  logic     mirror_ok_q;

  always_ff @(posedge clk_i) begin
    req_expect_q <= req_mirror[req_raddr];
    crd_expect_q <= crd_mirror[crd_raddr];
    if (busy_q) begin
      req_mirror[init_addr_q] <= '0;
      crd_mirror[init_addr_q] <= '0;
    end
    if (req_load) begin
      req_mirror[done_im_q] <= row1_i;
    end
    if (crd_load) begin
      crd_mirror[crd_wb_im_q] <= crd_wdata_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mirror_ok_q <= 1'b0;
    end else begin
      mirror_ok_q <= !busy_q;
    end
  end

  a_req_read_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mirror_ok_q |-> req_row_rd == req_expect_q)
  else $error("msf_credit_lane: request row read differs from the last write-back");

  a_crd_read_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mirror_ok_q |-> crd_row_rd == crd_expect_q)
  else $error("msf_credit_lane: credit row read differs from the last write-back");
`endif

endmodule
