// Clos core: slot counter, crossbars and plane lanes

module msf_clos_core
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG        = CFG_64,
    parameter  type         link_t     = msf_pkg::link_t,
    parameter  type         req_word_t = msf_pkg::req_word_t,
    parameter  type         crd_word_t = msf_pkg::crd_word_t,
    localparam int unsigned P          = CFG.n * CFG.k,
    localparam int unsigned CP         = CFG.m * CFG.k
) (
    input  logic                             clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    output tb_t                              tb_o,
    input  link_t     [    P-1:0]            launch_i,
    output link_t     [   CP-1:0]            cp_in_o,
    input  link_t     [   CP-1:0]            cp_out_i,
    output link_t     [CFG.k-1:0][CFG.m-1:0] om_in_o,
    input  req_word_t [    P-1:0]            req_i,
    output req_word_t [CFG.k-1:0][CFG.n-1:0] om_req_o,
    input  crd_word_t [CFG.k-1:0][CFG.n-1:0] om_crd_i,
    output crd_word_t [    P-1:0]            crd_o
);

  localparam int unsigned K = CFG.k;
  localparam int unsigned KM = CFG.k * CFG.m;
  localparam int unsigned SEL_W = K > 1 ? $clog2(K) : 1;
  localparam int unsigned TAU_W = $clog2(KM);

  typedef logic [SEL_W-1:0] sel_t;
  typedef sel_t [K-1:0] perm_t;
  typedef perm_t [KM-1:0] perm_tbl_t;
  typedef perm_t [K-1:0] perm_set_t;
  typedef perm_set_t [KM-1:0] set_tbl_t;
  typedef logic [TAU_W-1:0] tau_t;

  // Schedule tables, one permutation per slot of the k m slot period
  function automatic set_tbl_t im_fwd_table();
    set_tbl_t tbl;
    for (int unsigned tau = 0; tau < KM; tau++) begin
      for (int unsigned i = 0; i < K; i++) begin
        for (int unsigned s = 0; s < K; s++) begin
          tbl[tau][i][s] = sel_t'(im_to_cim(i, s, tau, CFG.k, CFG.m));
        end
      end
    end
    return tbl;
  endfunction

  function automatic perm_tbl_t cim_fwd_table();
    perm_tbl_t tbl;
    for (int unsigned tau = 0; tau < KM; tau++) begin
      for (int unsigned i = 0; i < K; i++) begin
        tbl[tau][i] = sel_t'(cim_to_out(i, tau, CFG.k));
      end
    end
    return tbl;
  endfunction

  function automatic perm_tbl_t com_fwd_table();
    perm_tbl_t tbl;
    for (int unsigned tau = 0; tau < KM; tau++) begin
      for (int unsigned p = 0; p < K; p++) begin
        tbl[tau][p] = sel_t'(com_to_om(p, tau, CFG.k));
      end
    end
    return tbl;
  endfunction

  function automatic perm_tbl_t invert(input perm_tbl_t fwd);
    perm_tbl_t tbl;
    tbl = '0;
    for (int unsigned tau = 0; tau < KM; tau++) begin
      for (int unsigned x = 0; x < K; x++) begin
        tbl[tau][fwd[tau][x]] = sel_t'(x);
      end
    end
    return tbl;
  endfunction

  function automatic set_tbl_t invert_set(input set_tbl_t fwd);
    set_tbl_t tbl;
    for (int unsigned tau = 0; tau < KM; tau++) begin
      for (int unsigned i = 0; i < K; i++) begin
        for (int unsigned x = 0; x < K; x++) begin
          tbl[tau][i][fwd[tau][i][x]] = sel_t'(x);
        end
      end
    end
    return tbl;
  endfunction

  // Port of IM (j - t) whose credit OM(j) puts on lane r in slot t
  function automatic set_tbl_t crd_lane_table(input set_tbl_t im_inv);
    set_tbl_t tbl;
    for (int unsigned tau = 0; tau < KM; tau++) begin
      for (int unsigned j = 0; j < K; j++) begin
        tbl[tau][j] = im_inv[tau][(j+K-tau%K)%K];
      end
    end
    return tbl;
  endfunction

  localparam set_tbl_t IM_FWD = im_fwd_table();
  localparam perm_tbl_t CIM_FWD = cim_fwd_table();
  localparam perm_tbl_t COM_FWD = com_fwd_table();
  localparam set_tbl_t IM_INV = invert_set(IM_FWD);
  localparam perm_tbl_t CIM_INV = invert(CIM_FWD);
  localparam perm_tbl_t COM_INV = invert(COM_FWD);
  localparam set_tbl_t CRD_LANE = crd_lane_table(IM_INV);

  // Cycles by which each crossbar's select trails its table
  // From the second cycle after reset on, a crossbar holds the permutation of
  // slot (c - DELAY) / 2 in cycle c = 2 slot + ph of the k m slot period. The
  // CIM and COM selects differ from that rule in the first cycle only, where
  // they keep their old reset values.
  localparam int unsigned CYC_W = TAU_W + 1;
  localparam int unsigned IM_DELAY = 0;
  localparam int unsigned CIM_DELAY = 1;
  localparam int unsigned COM_DELAY = 1 + 2 * VOMQ_OUT_OFS;
  localparam int unsigned REQ_CIM_DELAY = 2;
  localparam int unsigned CRD_LANE_DELAY = 1;
  localparam int unsigned CRD_CIM_DELAY = 2;
  localparam int unsigned CRD_IM_DELAY = 3;

  // The lookups count three cycles ahead of the time base, one for their own
  // register and one each for the two select registers of a crossbar.
  localparam int unsigned SEL_LEAD = 3;

  typedef logic [CYC_W-1:0] cyc_t;

  // Lookup counts in the first cycle after reset
  localparam cyc_t IM_START = cyc_t'(SEL_LEAD + 4 * KM - IM_DELAY);
  localparam cyc_t CIM_START = cyc_t'(SEL_LEAD + 4 * KM - CIM_DELAY);
  localparam cyc_t COM_START = cyc_t'(SEL_LEAD + 4 * KM - COM_DELAY);
  localparam cyc_t REQ_CIM_START = cyc_t'(SEL_LEAD + 4 * KM - REQ_CIM_DELAY);
  localparam cyc_t CRD_LANE_START = cyc_t'(SEL_LEAD + 4 * KM - CRD_LANE_DELAY);
  localparam cyc_t CRD_CIM_START = cyc_t'(SEL_LEAD + 4 * KM - CRD_CIM_DELAY);
  localparam cyc_t CRD_IM_START = cyc_t'(SEL_LEAD + 4 * KM - CRD_IM_DELAY);

  // Table row of cycle c for a select that trails by delay cycles
  function automatic tau_t slot_of(input int unsigned cycle, input int unsigned delay);
    return tau_t'(((cycle + 4 * KM - delay) % (2 * KM)) / 2);
  endfunction

  // Permutations of one module over the slot period
  function automatic perm_tbl_t module_table(input set_tbl_t tbl, input int unsigned a);
    perm_tbl_t column;
    for (int unsigned tau = 0; tau < KM; tau++) column[tau] = tbl[tau][a];
    return column;
  endfunction

  tb_t tb_q;
  tb_t tb_next;
  cyc_t tb_cycle;

  // Counts of the lookups, each reloaded from the slot counter or from the
  // first lookup of its group
  cyc_t cim_count;

  // Only the first count of each group feeds other lookups, so the counts of
  // the rest are left unused.
  // verilator lint_off UNUSEDSIGNAL
  cyc_t [2:0] shared_count_unused;
  cyc_t [K-1:0] im_count;
  cyc_t [K-1:0] crd_lane_count;
  cyc_t [K-1:0] crd_im_count;
  // verilator lint_on UNUSEDSIGNAL

  // Selects of the cycle after next, from the lookups
  perm_set_t im_sel_ahead;
  perm_t cim_sel_ahead;
  perm_t com_sel_ahead;
  perm_t req_cim_sel_ahead;
  perm_set_t crd_lane_sel_ahead;
  perm_t crd_cim_sel_ahead;
  perm_set_t crd_im_sel_ahead;

  // Registered selects as the crossbars hold them, for the checks
  perm_set_t im_sel_q;
  perm_t [K-1:0] cim_sel_copy;
  perm_t [K-1:0] com_sel_copy;
  perm_t cim_sel_q;
  perm_t com_sel_q;

  // Index order is [module][port]: im_q[i][r] leaves IM(i) for CIM(r),
  // cim_q[r][p] enters central point (r,p), com_in_q[r][p] is COM(r) input p
  // and com_q[r][j] leaves COM(r) for OM(j).
  link_t [K-1:0][K-1:0] launch_by_im;
  link_t [K-1:0][K-1:0] im_q;
  link_t [K-1:0][K-1:0] cim_in;
  link_t [K-1:0][K-1:0] cim_q;
  link_t [K-1:0][K-1:0] cp_out_by_com;
  link_t [K-1:0][K-1:0] com_in_q;
  link_t [K-1:0][K-1:0] com_q;
  logic [K-1:0][K-1:0] launch_vld;
  logic [K-1:0][K-1:0] im_vld;
  logic [K-1:0][K-1:0] cim_in_vld;
  logic [K-1:0][K-1:0] cim_vld;
  logic [K-1:0][K-1:0] com_in_vld;
  logic [K-1:0][K-1:0] com_vld;

  // Lane selects as the lane crossbars hold them
  perm_set_t lane_im_inv_q;
  perm_set_t lane_crd_sel_q;
  perm_t [K-1:0] lane_cim_fwd_copy;
  perm_t [K-1:0] lane_cim_inv_copy;
  perm_t lane_cim_fwd_dly_q;
  perm_t lane_cim_inv_q;
  perm_set_t lane_im_fwd_q;

  req_word_t [K-1:0][K-1:0] req_by_im;
  req_word_t [K-1:0][K-1:0] req_im_q;
  req_word_t [K-1:0][K-1:0] req_im_dly;
  req_word_t [K-1:0][K-1:0] req_cim_in;
  req_word_t [K-1:0][K-1:0] req_cim_q;
  req_word_t [K-1:0][K-1:0] req_cim_dly;
  crd_word_t [K-1:0][K-1:0] crd_lane_q;
  crd_word_t [K-1:0][K-1:0] crd_cim_in;
  crd_word_t [K-1:0][K-1:0] crd_cim_q;
  crd_word_t [K-1:0][K-1:0] crd_im_in;
  crd_word_t [K-1:0][K-1:0] crd_im_q;

  // The lane crossbars carry their word type whole and never read a valid
  // bit, so their valid inputs are tied off and their valid outputs unused.
  // verilator lint_off UNUSEDSIGNAL
  logic [4:0][K-1:0][K-1:0] lane_vld_unused;
  // verilator lint_on UNUSEDSIGNAL

  // Advance the time base
  always_comb begin
    tb_next = tb_q;
    tb_next.ph = ~tb_q.ph;
    if (tb_q.ph) begin
      tb_next.slot = tb_q.slot + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_q <= '0;
    end else begin
      tb_q <= tb_next;
    end
  end

  assign tb_o = tb_q;

  // Take the cycle of the schedule period from the slot counter
  assign tb_cycle = cyc_t'(tb_q);

  // Look up the shared selects two cycles ahead
  // The IM stage works on the slot of its own cycle, the CIM stage on the slot
  // of the cycle before, and the COM stage on the service slot of the cycle
  // before, which is VOMQ_OUT_OFS slots older. Each lookup is its own
  // instance and feeds the k crossbars of one stage, so that no select flop
  // drives every stage. The CIM lookup loads its count from the slot counter
  // and the other shared lookups load theirs from it. The per-module selects
  // have one lookup per module below, led in the same way by module 0.
  msf_clos_sel_lookup #(
      .PORTS(K),
      .SLOTS(KM),
      .TABLE(CIM_INV),
      .START(CIM_START),
      .SOURCE_START('0)
  ) u_cim_sel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .count_i(tb_cycle),
      .count_o(cim_count),
      .sel_o  (cim_sel_ahead)
  );

  msf_clos_sel_lookup #(
      .PORTS(K),
      .SLOTS(KM),
      .TABLE(COM_INV),
      .START(COM_START),
      .SOURCE_START(CIM_START)
  ) u_com_sel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .count_i(cim_count),
      .count_o(shared_count_unused[0]),
      .sel_o  (com_sel_ahead)
  );

  // Take the shared selects from the first module
  assign cim_sel_q          = cim_sel_copy[0];
  assign com_sel_q          = com_sel_copy[0];
  assign lane_cim_inv_q     = lane_cim_inv_copy[0];
  assign lane_cim_fwd_dly_q = lane_cim_fwd_copy[0];

  // View the port arrays by module and position
  assign launch_by_im       = launch_i;
  assign cp_out_by_com      = cp_out_i;
  assign req_by_im          = req_i;

  // Swap module and port between stages
  always_comb begin
    for (int unsigned a = 0; a < K; a++) begin
      for (int unsigned b = 0; b < K; b++) begin
        launch_vld[a][b] = launch_by_im[a][b].vld;
        cim_in[a][b]     = im_q[b][a];
        cim_in_vld[a][b] = im_vld[b][a];
        com_in_vld[a][b] = com_in_q[a][b].vld;
      end
    end
  end

  // Cross the IM, CIM and COM, one register each
  // The COM input register is a plain register row and not a crossbar with
  // the identity select, because a kept leaf boundary stops the constant
  // select from reducing the crossbar to flops in synthesis.
  for (genvar a = 0; a < K; a++) begin : g_module
    // The request lane crosses IM(i) with the same select as the cells
    msf_clos_sel_lookup #(
        .PORTS(K),
        .SLOTS(KM),
        .TABLE(module_table(IM_INV, a)),
        .START(IM_START),
        .SOURCE_START(a == 0 ? '0 : IM_START)
    ) u_im_sel (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .count_i(a == 0 ? tb_cycle : im_count[0]),
        .count_o(im_count[a]),
        .sel_o  (im_sel_ahead[a])
    );

    msf_clos_xbar #(
        .data_t(link_t),
        .PORTS(K),
        .SEL_RESET(IM_INV[0][a]),
        .SEL_NEXT_RESET(IM_INV[slot_of(1, IM_DELAY)][a])
    ) u_im (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(1'b1),
        .sel_ahead_i(im_sel_ahead[a]),
        .sel_o(im_sel_q[a]),
        .vld_i(launch_vld[a]),
        .data_i(launch_by_im[a]),
        .vld_o(im_vld[a]),
        .data_o(im_q[a])
    );

    msf_clos_xbar #(
        .data_t(link_t),
        .PORTS(K),
        .SEL_RESET(CIM_INV[0]),
        .SEL_NEXT_RESET(CIM_INV[slot_of(1, CIM_DELAY)])
    ) u_cim (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(1'b1),
        .sel_ahead_i(cim_sel_ahead),
        .sel_o(cim_sel_copy[a]),
        .vld_i(cim_in_vld[a]),
        .data_i(cim_in[a]),
        .vld_o(cim_vld[a]),
        .data_o(cim_q[a])
    );

    msf_clos_lane_dly #(
        .data_t(link_t),
        .PORTS (K)
    ) u_com_in (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .data_i(cp_out_by_com[a]),
        .data_o(com_in_q[a])
    );

    msf_clos_xbar #(
        .data_t(link_t),
        .PORTS(K),
        .SEL_RESET(COM_INV[tau_t'(0-VOMQ_OUT_OFS)]),
        .SEL_NEXT_RESET(COM_INV[slot_of(1, COM_DELAY)])
    ) u_com (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(1'b1),
        .sel_ahead_i(com_sel_ahead),
        .sel_o(com_sel_copy[a]),
        .vld_i(com_in_vld[a]),
        .data_i(com_in_q[a]),
        .vld_o(com_vld[a]),
        .data_o(com_q[a])
    );
  end

  // Drive the stage outputs with their reset valid bits
  always_comb begin
    for (int unsigned a = 0; a < K; a++) begin
      for (int unsigned b = 0; b < K; b++) begin
        cp_in_o[a*K+b]     = cim_q[a][b];
        cp_in_o[a*K+b].vld = cim_vld[a][b];
        om_in_o[a][b]      = com_q[b][a];
        om_in_o[a][b].vld  = com_vld[b][a];
      end
    end
  end

  // Look up the shared lane selects two cycles ahead
  // A lane select holds for both cycles of a slot. The first stage of each
  // direction takes the slot's own permutation and the second the one of the
  // slot before. The OM drives each credit word one cycle into its slot, so
  // the credit lane and IM selects change in the middle of the slot and the
  // credit CIM select at its start.
  msf_clos_sel_lookup #(
      .PORTS(K),
      .SLOTS(KM),
      .TABLE(CIM_INV),
      .START(REQ_CIM_START),
      .SOURCE_START(CIM_START)
  ) u_req_cim_sel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .count_i(cim_count),
      .count_o(shared_count_unused[1]),
      .sel_o  (req_cim_sel_ahead)
  );

  msf_clos_sel_lookup #(
      .PORTS(K),
      .SLOTS(KM),
      .TABLE(CIM_FWD),
      .START(CRD_CIM_START),
      .SOURCE_START(CIM_START)
  ) u_crd_cim_sel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .count_i(cim_count),
      .count_o(shared_count_unused[2]),
      .sel_o  (crd_cim_sel_ahead)
  );

  // Route the lanes between stages
  always_comb begin
    for (int unsigned a = 0; a < K; a++) begin
      for (int unsigned b = 0; b < K; b++) begin
        req_cim_in[a][b] = req_im_dly[b][a];
        crd_cim_in[a][b] = crd_lane_q[b][a];
        crd_im_in[a][b]  = crd_cim_q[b][a];
      end
    end
  end

  // Carry requests through IM and CIM, straight through the COM, and credits
  // back through CIM and IM
  // Each request stage takes two registers, a crossbar register and a delay
  // register, so a word keeps its cycle within the slot and each stage adds
  // exactly one slot. A credit word leaves the OM from a register one cycle
  // into its slot and then crosses the lane, CIM and IM crossbar registers,
  // so it reaches the port in the same cycle of the slot two slots later.
  for (genvar a = 0; a < K; a++) begin : g_lane
    msf_clos_sel_lookup #(
        .PORTS(K),
        .SLOTS(KM),
        .TABLE(module_table(CRD_LANE, a)),
        .START(CRD_LANE_START),
        .SOURCE_START(a == 0 ? '0 : CRD_LANE_START)
    ) u_crd_lane_sel (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .count_i(a == 0 ? tb_cycle : crd_lane_count[0]),
        .count_o(crd_lane_count[a]),
        .sel_o  (crd_lane_sel_ahead[a])
    );

    msf_clos_sel_lookup #(
        .PORTS(K),
        .SLOTS(KM),
        .TABLE(module_table(IM_FWD, a)),
        .START(CRD_IM_START),
        .SOURCE_START(a == 0 ? '0 : CRD_IM_START)
    ) u_crd_im_sel (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .count_i(a == 0 ? tb_cycle : crd_im_count[0]),
        .count_o(crd_im_count[a]),
        .sel_o  (crd_im_sel_ahead[a])
    );

    msf_clos_xbar #(
        .data_t        (req_word_t),
        .PORTS         (K),
        .RESET_DATA    (1'b1),
        .SEL_RESET     (IM_INV[0][a]),
        .SEL_NEXT_RESET(IM_INV[slot_of(1, IM_DELAY)][a])
    ) u_req_im (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(1'b1),
        .sel_ahead_i(im_sel_ahead[a]),
        .sel_o(lane_im_inv_q[a]),
        .vld_i('0),
        .data_i(req_by_im[a]),
        .vld_o(lane_vld_unused[0][a]),
        .data_o(req_im_q[a])
    );

    msf_clos_xbar #(
        .data_t        (req_word_t),
        .PORTS         (K),
        .RESET_DATA    (1'b1),
        .SEL_RESET     (CIM_INV[tau_t'(KM-1)]),
        .SEL_NEXT_RESET(CIM_INV[slot_of(1, REQ_CIM_DELAY)])
    ) u_req_cim (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(1'b1),
        .sel_ahead_i(req_cim_sel_ahead),
        .sel_o(lane_cim_inv_copy[a]),
        .vld_i('0),
        .data_i(req_cim_in[a]),
        .vld_o(lane_vld_unused[1][a]),
        .data_o(req_cim_q[a])
    );

    // Put the word for port s of IM (j - t) on lane im_to_cim(j - t, s, t)
    msf_clos_xbar #(
        .data_t        (crd_word_t),
        .PORTS         (K),
        .RESET_DATA    (1'b1),
        .SEL_RESET     (CRD_LANE[slot_of(0, CRD_LANE_DELAY)][a]),
        .SEL_NEXT_RESET(CRD_LANE[slot_of(1, CRD_LANE_DELAY)][a])
    ) u_crd_lane (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(1'b1),
        .sel_ahead_i(crd_lane_sel_ahead[a]),
        .sel_o(lane_crd_sel_q[a]),
        .vld_i('0),
        .data_i(om_crd_i[a]),
        .vld_o(lane_vld_unused[4][a]),
        .data_o(crd_lane_q[a])
    );

    // Send what arrives on CIM input j back to output (j - t)
    msf_clos_xbar #(
        .data_t        (crd_word_t),
        .PORTS         (K),
        .RESET_DATA    (1'b1),
        .SEL_RESET     (CIM_FWD[slot_of(0, CRD_CIM_DELAY)]),
        .SEL_NEXT_RESET(CIM_FWD[slot_of(1, CRD_CIM_DELAY)])
    ) u_crd_cim (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(1'b1),
        .sel_ahead_i(crd_cim_sel_ahead),
        .sel_o(lane_cim_fwd_copy[a]),
        .vld_i('0),
        .data_i(crd_cim_in[a]),
        .vld_o(lane_vld_unused[2][a]),
        .data_o(crd_cim_q[a])
    );

    msf_clos_xbar #(
        .data_t        (crd_word_t),
        .PORTS         (K),
        .RESET_DATA    (1'b1),
        .SEL_RESET     (IM_FWD[slot_of(0, CRD_IM_DELAY)][a]),
        .SEL_NEXT_RESET(IM_FWD[slot_of(1, CRD_IM_DELAY)][a])
    ) u_crd_im (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(1'b1),
        .sel_ahead_i(crd_im_sel_ahead[a]),
        .sel_o(lane_im_fwd_q[a]),
        .vld_i('0),
        .data_i(crd_im_in[a]),
        .vld_o(lane_vld_unused[3][a]),
        .data_o(crd_im_q[a])
    );

    // Delay each stage by the second cycle of its slot
    msf_clos_lane_dly #(
        .data_t(req_word_t),
        .PORTS (K)
    ) u_req_im_dly (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .data_i(req_im_q[a]),
        .data_o(req_im_dly[a])
    );

    msf_clos_lane_dly #(
        .data_t(req_word_t),
        .PORTS (K)
    ) u_req_cim_dly (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .data_i(req_cim_q[a]),
        .data_o(req_cim_dly[a])
    );
  end

  // Deliver lane r of CIM(r) output j to OM(j), and IM(i) output s to port
  // i n + s
  always_comb begin
    for (int unsigned a = 0; a < K; a++) begin
      for (int unsigned b = 0; b < K; b++) begin
        om_req_o[a][b]   = req_cim_dly[b][a];
        crd_o[a*CFG.n+b] = crd_im_q[a][b];
      end
    end
  end

  // Checks of the select pipeline, in simulation and in the proofs
`ifndef SYNTHESIS
  `define MSF_CLOS_SEL_CHECKS
`elsif FORMAL
  `define MSF_CLOS_SEL_CHECKS
`endif

`ifdef MSF_CLOS_SEL_CHECKS
  // Mark the cycles after the first one out of reset
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // Compare the lookups with the tables two cycles ahead, and the registered
  // selects of every crossbar with the tables in every cycle
  logic ahead_ok;
  logic held_ok;

  function automatic logic all_equal_to(input perm_t [K-1:0] copy, input perm_t want);
    logic equal;
    equal = 1'b1;
    for (int unsigned a = 0; a < K; a++) equal &= copy[a] == want;
    return equal;
  endfunction

  always_comb begin
    int unsigned ahead;
    int unsigned now;
    ahead = 32'(tb_cycle) + 2;
    now = 32'(tb_cycle);
    ahead_ok = cim_sel_ahead == CIM_INV[slot_of(ahead, CIM_DELAY)] && com_sel_ahead == COM_INV[
        slot_of(ahead, COM_DELAY)] && req_cim_sel_ahead == CIM_INV[slot_of(ahead, REQ_CIM_DELAY)] &&
        crd_cim_sel_ahead == CIM_FWD[slot_of(ahead, CRD_CIM_DELAY)];
    held_ok = all_equal_to(lane_cim_inv_copy, CIM_INV[slot_of(now, REQ_CIM_DELAY)]) &&
        all_equal_to(lane_cim_fwd_copy, CIM_FWD[slot_of(now, CRD_CIM_DELAY)]);
    if (started_q) begin
      held_ok &= all_equal_to(cim_sel_copy, CIM_INV[slot_of(now, CIM_DELAY)]);
      held_ok &= all_equal_to(com_sel_copy, COM_INV[slot_of(now, COM_DELAY)]);
    end else begin
      held_ok &= all_equal_to(cim_sel_copy, CIM_INV[0]);
      held_ok &= all_equal_to(com_sel_copy, COM_INV[tau_t'(0-VOMQ_OUT_OFS)]);
    end
    for (int unsigned a = 0; a < K; a++) begin
      ahead_ok &= im_sel_ahead[a] == IM_INV[slot_of(ahead, IM_DELAY)][a];
      ahead_ok &= crd_lane_sel_ahead[a] == CRD_LANE[slot_of(ahead, CRD_LANE_DELAY)][a];
      ahead_ok &= crd_im_sel_ahead[a] == IM_FWD[slot_of(ahead, CRD_IM_DELAY)][a];
      held_ok &= im_sel_q[a] == IM_INV[slot_of(now, IM_DELAY)][a];
      held_ok &= lane_im_inv_q[a] == IM_INV[slot_of(now, IM_DELAY)][a];
      held_ok &= lane_crd_sel_q[a] == CRD_LANE[slot_of(now, CRD_LANE_DELAY)][a];
      held_ok &= lane_im_fwd_q[a] == IM_FWD[slot_of(now, CRD_IM_DELAY)][a];
    end
  end

`ifdef FORMAL
  // Give the proofs the one-expression forms
  f_sel_ahead :
  assert property (@(posedge clk_i) !rst_ni || ahead_ok);

  f_sel_held :
  assert property (@(posedge clk_i) !rst_ni || held_ok);
`endif
`endif
  `undef MSF_CLOS_SEL_CHECKS

`ifndef SYNTHESIS
  // Elaboration checks
  initial begin
    if (CFG.n != CFG.k || CFG.m != CFG.k) $fatal(1, "msf_clos_core: n = k = m required");
    if ((KM & (KM - 1)) != 0 || (1 << SLOT_W_MAX) % KM != 0) begin
      $fatal(1, "msf_clos_core: k m must be a power of two dividing the slot period");
    end
    if (VOMQ_IN_OFS != 1 || OM_IN_OFS != VOMQ_OUT_OFS + 1 || LANE_LAT != 2) begin
      $fatal(1, "msf_clos_core: pipeline offsets do not match the stage registers");
    end
  end

  tau_t tau_now;

  assign tau_now = tau_t'(tb_q.slot);

  // Every lookup and every crossbar select follows its table
  a_sel_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_ok)
  else $error("msf_clos_core: a select lookup is not two cycles ahead of its table");

  a_sel_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_ok)
  else $error("msf_clos_core: a crossbar select differs from its table");

  function automatic logic is_perm(input perm_t sel);
    logic [K-1:0] seen;
    seen = '0;
    for (int unsigned x = 0; x < K; x++) seen[sel[x]] = 1'b1;
    return &seen;
  endfunction

  // Every stage is a permutation in every cycle
  function automatic logic is_perm_set(input perm_set_t sel);
    logic all_perm;
    all_perm = 1'b1;
    for (int unsigned a = 0; a < K; a++) all_perm &= is_perm(sel[a]);
    return all_perm;
  endfunction

  a_im_perm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_perm_set(im_sel_q))
  else $error("msf_clos_core: IM select is not a permutation");

  a_cim_perm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_perm(cim_sel_q))
  else $error("msf_clos_core: CIM select is not a permutation");

  a_com_perm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_perm(com_sel_q))
  else $error("msf_clos_core: COM select is not a permutation");

  a_lane_perm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_perm_set(
      lane_im_inv_q
  ) && is_perm_set(
      lane_crd_sel_q
  ) && is_perm_set(
      lane_im_fwd_q
  ) && is_perm(
      lane_cim_inv_q
  ) && is_perm(
      lane_cim_fwd_dly_q
  ))
  else $error("msf_clos_core: lane select is not a permutation");

  // Request lane selects and the credit CIM select hold for both cycles of a
  // slot
  a_lane_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tb_q.ph |-> lane_im_inv_q == $past(
      lane_im_inv_q
  ) && lane_cim_inv_q == $past(
      lane_cim_inv_q
  ) && lane_cim_fwd_dly_q == $past(
      lane_cim_fwd_dly_q
  ))
  else $error("msf_clos_core: lane select changed inside a slot");

  // The credit CIM select is the one of the slot before
  a_lane_dly_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_cim_fwd_dly_q == CIM_FWD[tau_t'(tau_now-1'b1)])
  else $error("msf_clos_core: credit CIM select is not the one of the slot before");

  // The credit lane and IM selects change between phase 0 and phase 1, and
  // hold from phase 1 into phase 0 of the next slot
  a_lane_dly_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tb_q.ph |-> lane_crd_sel_q == $past(
      lane_crd_sel_q
  ) && lane_im_fwd_q == $past(
      lane_im_fwd_q
  ))
  else $error("msf_clos_core: credit lane or IM select changed between the beats");

  // The credit lane of OM(j) and the request crossbar of IM (j - t) use one
  // permutation, so credits reach the port that the schedule names
  a_crd_lane_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_q.ph |-> lane_crd_sel_q[0] == lane_im_inv_q[sel_t'(32'(K)-32'(tau_now))])
  else $error("msf_clos_core: credit lane select does not follow the IM rotation");

  // Every crossbar holds the same copy of a shared select
  function automatic logic all_equal(input perm_t [K-1:0] copy);
    logic equal;
    equal = 1'b1;
    for (int unsigned a = 1; a < K; a++) equal &= copy[a] == copy[0];
    return equal;
  endfunction

  a_sel_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni) all_equal(
      cim_sel_copy
  ) && all_equal(
      com_sel_copy
  ) && all_equal(
      lane_cim_inv_copy
  ) && all_equal(
      lane_cim_fwd_copy
  ))
  else $error("msf_clos_core: crossbar copies of a select differ");

  // Both beats of a cell take the same path
  a_cim_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tb_q.ph |-> cim_sel_q == $past(
      cim_sel_q
  ))
  else $error("msf_clos_core: CIM select changed inside a cell");

  a_com_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tb_q.ph |-> com_sel_q == $past(
      com_sel_q
  ))
  else $error("msf_clos_core: COM select changed inside a cell");

  a_im_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tb_q.ph |-> im_sel_q == $past(im_sel_q))
  else $error("msf_clos_core: IM select changed inside a cell");

  // Track the central points each input visits in every k m slots
  logic [P-1:0][CP-1:0] visited_q;
  logic [P-1:0][CP-1:0] visited_next;
  logic                 visit_twice;
  logic                 visit_all;

  always_comb begin
    visited_next = visited_q;
    visit_twice  = 1'b0;
    for (int unsigned r = 0; r < K; r++) begin
      for (int unsigned p = 0; p < K; p++) begin
        visit_twice |= visited_q[32'(cim_sel_q[p])*CFG.n+32'(im_sel_q[cim_sel_q[p]][r])][r*K+p];
        visited_next[32'(cim_sel_q[p])*CFG.n+32'(im_sel_q[cim_sel_q[p]][r])][r*K+p] = 1'b1;
      end
    end
    visit_all = 1'b1;
    for (int unsigned port = 0; port < P; port++) begin
      visit_all &= &visited_next[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visited_q <= '0;
    end else if (tb_q.ph) begin
      visited_q <= tau_now == tau_t'(KM - 1) ? '0 : visited_next;
    end
  end

  a_visit_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tb_q.ph |-> !visit_twice)
  else $error("msf_clos_core: an input visited a central point twice in one frame");

  a_visit_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_q.ph && tau_now == tau_t'(KM - 1) |-> visit_all)
  else $error("msf_clos_core: an input missed a central point in a frame");
`endif

endmodule
