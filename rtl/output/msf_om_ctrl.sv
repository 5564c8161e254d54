// Output module control block

module msf_om_ctrl
  import msf_pkg::*;
#(
    parameter cfg_t CFG = CFG_64,
    parameter type om_out_status_t = msf_pkg::om_out_status_t,
    parameter type om_ev_t = msf_pkg::om_ev_t,
    parameter  int unsigned ROWS            = CFG.om_bank_rows > (CFG.n * CFG.credit_cap_max + CFG.om_banks - 2 * CFG.m + 1) /
        (CFG.om_banks - CFG.m + 1) ? CFG.om_bank_rows :
        (CFG.n * CFG.credit_cap_max + CFG.om_banks - 2 * CFG.m + 1) / (CFG.om_banks - CFG.m + 1),
    parameter int unsigned REJOIN_LEAD = 4 * CFG.k,
    parameter int unsigned PLAN_W = $clog2(CFG.credit_cap_max + CFG.m + 16 + REJOIN_LEAD),
    parameter int unsigned ENTRY_W = 2 + $clog2(CFG.om_banks) + $clog2(ROWS) + CLS_W + PLAN_W,
    localparam int unsigned LANES = CFG.m,
    localparam int unsigned OUTS = CFG.n,
    localparam int unsigned BANKS = CFG.om_banks,
    localparam int unsigned LANE_W = LANES > 1 ? $clog2(LANES) : 1,
    localparam int unsigned OUT_W = OUTS > 1 ? $clog2(OUTS) : 1,
    localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1,
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1
) (
    input  logic                                                         clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic           [MOD_W-1:0]                                   om_idx_i,
    input  tb_t                                                          tb_i,
    // Arriving headers, phase 0 of slot A
    input  logic           [LANES-1:0]                                   in_vld_i,
    input  logic           [LANES-1:0]                                   in_sop_i,
    input  hdr_t           [LANES-1:0]                                   in_hdr_i,
    // Corrected headers to store, phase 1 of slot A
    output hdr_t           [LANES-1:0]                                   store_hdr_o,
    // Lead of each plan of slot A over its earliest read slot, in phase 1
    output logic           [LANES-1:0][         PLAN_W-1:0]              next_lead_o,
    // Writes of slot A, held through slot A + 1
    output logic           [LANES-1:0]                                   arr_wr_o,
    output logic           [LANES-1:0][         PLAN_W-1:0]              arr_plan_o,
    output logic           [BANKS-1:0]                                   read_free_o,
    // Picks of the allocator
    input  logic           [LANES-1:0]                                   pick_wr_i,
    input  logic           [LANES-1:0]                                   pick_ok_i,
    input  logic           [LANES-1:0][         BANK_W-1:0]              pick_bank_i,
    input  logic           [LANES-1:0]                                   pick_second_i,
    input  logic           [LANES-1:0]                                   pick_clash_i,
    input  logic           [LANES-1:0][         PLAN_W-1:0]              pick_plan_i,
    input  logic           [BANKS-1:0]                                   pick_first_mask_i,
    input  logic           [BANKS-1:0]                                   pick_second_mask_i,
    // Free-row lists
    input  logic           [BANKS-1:0][          ROW_W-1:0]              row_i,
    input  logic           [BANKS-1:0]                                   row_corr_i,
    input  logic           [BANKS-1:0]                                   row_fatal_i,
    output logic           [BANKS-1:0]                                   row_push_o,
    output logic           [BANKS-1:0][          ROW_W-1:0]              row_push_row_o,
    // Address queues
    output logic           [ OUTS-1:0][$clog2(LANES+1)-1:0]              aq_push_cnt_o,
    output logic           [ OUTS-1:0][          LANES-1:0][ENTRY_W-1:0] aq_push_entry_o,
    output logic           [ OUTS-1:0]                                   aq_pop_o,
    input  logic           [ OUTS-1:0][        ENTRY_W-1:0]              aq_head_i,
    input  logic           [ OUTS-1:0]                                   aq_head_vld_i,
    input  logic           [ OUTS-1:0]                                   aq_corr_i,
    input  logic           [ OUTS-1:0]                                   aq_fatal_i,
    // Bank writes in slot A + 3
    output logic           [BANKS-1:0]                                   wr_en_o,
    output logic           [BANKS-1:0][          ROW_W-1:0]              wr_row_o,
    output logic           [BANKS-1:0][         LANE_W-1:0]              wr_lane_o,
    // Bank reads, phase 1 of slot R
    output logic           [BANKS-1:0]                                   rd_en_o,
    output logic           [BANKS-1:0][          ROW_W-1:0]              rd_row_o,
    output logic           [ OUTS-1:0]                                   rd_out_vld_o,
    output logic           [ OUTS-1:0][         BANK_W-1:0]              rd_out_bank_o,
    output logic           [ OUTS-1:0][          CLS_W-1:0]              rd_out_cls_o,
    // Read checks from the bank side, one cycle each
    input  logic           [ OUTS-1:0]                                   chk_corr_i,
    input  logic           [ OUTS-1:0]                                   chk_uncorr_i,
    input  logic           [ OUTS-1:0]                                   chk_hdr_drop_i,
    input  logic           [ OUTS-1:0]                                   chk_mismatch_i,
    input  logic           [ OUTS-1:0]                                   eg_rdy_i,
    output om_out_status_t [ OUTS-1:0]                                   status_o,
    output om_ev_t                                                       ev_o
);

  localparam int unsigned RANK_W = $clog2(LANES + 1);
  localparam int unsigned OCC_W = $clog2(CFG.credit_cap_max + LANES + 1) + 1;
  localparam int unsigned EV_W = 4;
  localparam int unsigned EARLIEST = 4;
  localparam int unsigned STALL_SLOTS = 8;
  localparam int unsigned RUN_W = $clog2(STALL_SLOTS + 1);

  typedef logic [PLAN_W-1:0] plan_t;

  // Address queue entry
  typedef struct packed {
    logic              dead;   // no cell, allocation failed
    logic              clash;  // shares its bank with another read of its planned slot
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [CLS_W-1:0]  cls;
    plan_t             plan;
  } entry_t;

  // Check the entry width handed to the address queues
  if (ENTRY_W != $bits(entry_t)) begin : g_entry_w_check
    $error(
        "msf_om_ctrl: ENTRY_W %0d does not match the entry of %0d bits", ENTRY_W, $bits(entry_t)
    );
  end

  typedef enum logic [2:0] {
    ARR_NONE,
    ARR_WRITE,
    ARR_VOID,
    ARR_DROP,
    ARR_ROUTE_BAD,
    ARR_MODULE_BAD,
    ARR_META_BAD
  } arr_kind_e;

  // Lane state down the write pipeline
  typedef struct packed {
    logic              wr;
    logic [OUT_W-1:0]  out;
    logic [CLS_W-1:0]  cls;
    plan_t             plan;
    logic [RANK_W-1:0] rank;
  } lane_t;

  // Add up lane flags in a balanced tree
  function automatic logic [RANK_W-1:0] count_lanes(input logic [LANES-1:0] flags);
    logic [LANES-1:0][RANK_W-1:0] sum;
    for (int lane = 0; lane < LANES; lane++) begin
      sum[lane] = RANK_W'(flags[lane]);
    end
    for (int span = 1; span < LANES; span = span * 2) begin
      for (int lane = 0; lane + span < LANES; lane = lane + 2 * span) begin
        sum[lane] = sum[lane] + sum[lane+span];
      end
    end
    return sum[0];
  endfunction

  logic  slot_end;
  logic  phase0;
  plan_t slot_now;

  assign slot_end = tb_i.ph;
  assign phase0   = !tb_i.ph;
  assign slot_now = tb_i.slot[PLAN_W-1:0];

  // ---------------------------------------------------------------------------
  // Header intake, phase 0 of slot A

  route_t [LANES-1:0] dec_route;
  meta_t  [LANES-1:0] dec_meta;
  logic   [LANES-1:0] dec_route_ok;
  logic   [LANES-1:0] dec_meta_ok;
  logic   [LANES-1:0] dec_corr;

  logic   [LANES-1:0] hd_vld_q;
  route_t [LANES-1:0] hd_route_q;
  meta_t  [LANES-1:0] hd_meta_q;
  logic   [LANES-1:0] hd_route_ok_q;
  logic   [LANES-1:0] hd_meta_ok_q;
  logic   [LANES-1:0] hd_corr_q;
  logic   [LANES-1:0] dec_om_ok;
  logic   [LANES-1:0] hd_om_ok_q;

  for (genvar a = 0; a < LANES; a++) begin : g_in
    msf_hdr_dec u_dec (
        .hdr_i     (in_hdr_i[a]),
        .route_o   (dec_route[a]),
        .meta_o    (dec_meta[a]),
        .route_ok_o(dec_route_ok[a]),
        .meta_ok_o (dec_meta_ok[a]),
        .corr_o    (dec_corr[a])
    );

    assign dec_om_ok[a] = (dec_route[a].dst >> OUT_W) == PORT_W'(om_idx_i);

    msf_hdr_enc u_enc (
        .route_i(hd_route_q[a]),
        .meta_i (hd_meta_q[a]),
        .hdr_o  (store_hdr_o[a])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hd_vld_q      <= '0;
      hd_route_q    <= '0;
      hd_meta_q     <= '0;
      hd_route_ok_q <= '0;
      hd_meta_ok_q  <= '0;
      hd_corr_q     <= '0;
      hd_om_ok_q    <= '0;
    end else if (phase0) begin
      hd_vld_q      <= in_vld_i & in_sop_i;
      hd_route_q    <= dec_route;
      hd_meta_q     <= dec_meta;
      hd_route_ok_q <= dec_route_ok;
      hd_meta_ok_q  <= dec_meta_ok;
      hd_corr_q     <= dec_corr & in_vld_i & in_sop_i;
      hd_om_ok_q    <= dec_om_ok;
    end
  end

  // ---------------------------------------------------------------------------
  // Classify and plan, phase 1 of slot A

  arr_kind_e [LANES-1:0]             kind;
  lane_t     [LANES-1:0]             cl_lane;
  logic      [ OUTS-1:0][RANK_W-1:0] arr_count;
  logic      [ OUTS-1:0][RANK_W-1:0] in_freed;
  plan_t     [ OUTS-1:0]             ahead_q;
  plan_t     [ OUTS-1:0]             ahead_d;
  plan_t     [ OUTS-1:0]             lead;
  logic      [ OUTS-1:0]             rejoin_q;
  plan_t                             earliest;

  assign earliest = slot_now + plan_t'(EARLIEST);

  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      if (!hd_vld_q[a]) begin
        kind[a] = ARR_NONE;
      end else if (!hd_route_ok_q[a]) begin
        kind[a] = ARR_ROUTE_BAD;
      end else if (hd_route_q[a].vd) begin
        kind[a] = ARR_VOID;
      end else if (!hd_om_ok_q[a]) begin
        kind[a] = ARR_MODULE_BAD;
      end else if (hd_route_q[a].drp) begin
        kind[a] = ARR_DROP;
      end else if (!hd_meta_ok_q[a]) begin
        kind[a] = ARR_META_BAD;
      end else begin
        kind[a] = ARR_WRITE;
      end
    end
  end

  // Match each arrival to its output
  logic [LANES-1:0][OUT_W-1:0] arr_out;
  logic [LANES-1:0] arr_wr;
  logic [LANES-1:0] arr_freed;
  logic [OUTS-1:0][LANES-1:0] wr_hit;
  logic [OUTS-1:0][LANES-1:0] freed_hit;
  logic [LANES-1:0][LANES-1:0] wr_before;
  plan_t [OUTS-1:0] plan_base;

  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      arr_out[a]   = hd_route_q[a].dst[OUT_W-1:0];
      arr_wr[a]    = (kind[a] == ARR_WRITE);
      arr_freed[a] = (kind[a] == ARR_DROP) || (kind[a] == ARR_META_BAD);
      for (int d = 0; d < OUTS; d++) begin
        wr_hit[d][a]    = arr_wr[a] && (arr_out[a] == OUT_W'(d));
        freed_hit[d][a] = arr_freed[a] && (arr_out[a] == OUT_W'(d));
      end
      for (int o = 0; o < LANES; o++) begin
        wr_before[a][o] = (o < a) && arr_wr[o] && (arr_out[o] == arr_out[a]);
      end
    end
  end

  // Count writes per output and rank each write among the earlier lanes
  // Plan the first cell after a return to the plan REJOIN_LEAD slots late.
  // Credits and reads then both run at one per slot, so the slots stay as
  // standing cells that cover the jitter of a credit loop restarted empty.
  // Only a return after a stall of STALL_SLOTS since the last return takes
  // the lead, because a slow port keeps its slack in the egress queue and
  // the lead would overfill it.
  always_comb begin
    for (int d = 0; d < OUTS; d++) begin
      arr_count[d] = count_lanes(wr_hit[d]);
      in_freed[d]  = count_lanes(freed_hit[d]);
      lead[d] = (rejoin_q[d] && 32'(ahead_q[d]) < REJOIN_LEAD) ? plan_t'(REJOIN_LEAD) : ahead_q[d];
      plan_base[d] = earliest + lead[d];
    end
    for (int a = 0; a < LANES; a++) begin
      cl_lane[a].wr   = arr_wr[a];
      cl_lane[a].out  = arr_out[a];
      cl_lane[a].cls  = hd_route_q[a].cls;
      cl_lane[a].rank = count_lanes(wr_before[a]);
      cl_lane[a].plan = plan_base[arr_out[a]] + plan_t'(cl_lane[a].rank);
    end
    for (int d = 0; d < OUTS; d++) begin
      if (arr_count[d] != '0) begin
        ahead_d[d] = lead[d] + plan_t'(arr_count[d]) - plan_t'(1);
      end else begin
        ahead_d[d] = (ahead_q[d] == '0) ? '0 : ahead_q[d] - plan_t'(1);
      end
    end
  end

  // Lane state for slots A + 1, A + 2 and A + 3
  lane_t [LANES-1:0] s1_q;
  lane_t [LANES-1:0] s2_q;
  lane_t [LANES-1:0] wb_q;
  logic [LANES-1:0] wb_ok_q;
  logic [LANES-1:0] wb_clash_q;
  logic [LANES-1:0][BANK_W-1:0] wb_bank_q;
  logic [LANES-1:0] wb_second_q;
  logic [BANKS-1:0] wb_second_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q          <= '0;
      s1_q             <= '0;
      s2_q             <= '0;
      wb_q             <= '0;
      wb_ok_q          <= '0;
      wb_clash_q       <= '0;
      wb_bank_q        <= '0;
      wb_second_q      <= '0;
      wb_second_mask_q <= '0;
    end else if (slot_end) begin
      ahead_q          <= ahead_d;
      s1_q             <= cl_lane;
      s2_q             <= s1_q;
      wb_q             <= s2_q;
      wb_ok_q          <= pick_ok_i;
      wb_clash_q       <= pick_clash_i;
      wb_bank_q        <= pick_bank_i;
      wb_second_q      <= pick_second_i;
      wb_second_mask_q <= pick_second_mask_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank allocation, slots A + 1 and A + 2

  logic  [LANES-1:0] s2_wr;
  plan_t [LANES-1:0] s2_plan;

  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      next_lead_o[a] = lead[arr_out[a]] + plan_t'(cl_lane[a].rank);
      arr_wr_o[a]    = s1_q[a].wr;
      arr_plan_o[a]  = s1_q[a].plan;
      s2_wr[a]       = s2_q[a].wr;
      s2_plan[a]     = s2_q[a].plan;
    end
  end

  // ---------------------------------------------------------------------------
  // Free rows, pops in phase 1 of slot A + 2 and phase 0 of slot A + 3

  logic [BANKS-1:0][ROW_W-1:0] first_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_row_q <= '0;
    end else if (phase0) begin
      first_row_q <= row_i;
    end
  end

  // Steer a write's lane to its bank, first writes or second writes
  function automatic logic [BANKS-1:0][LANE_W-1:0] write_lanes(
      input lane_t [LANES-1:0] lanes, input logic [LANES-1:0] ok,
      input logic [LANES-1:0][BANK_W-1:0] bank, input logic [LANES-1:0] second,
      input logic want_second);
    logic [BANKS-1:0][LANE_W-1:0] sel;
    sel = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int a = 0; a < LANES; a++) begin
        if (lanes[a].wr && ok[a] && (second[a] == want_second) && (bank[a] == BANK_W'(b))) begin
          sel[b] |= LANE_W'(a);
        end
      end
    end
    return sel;
  endfunction

  // Register the writes of slot A + 3, first writes for phase 0 and second ones for phase 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_o   <= '0;
      wr_lane_o <= '0;
    end else if (slot_end) begin
      wr_en_o   <= pick_first_mask_i;
      wr_lane_o <= write_lanes(s2_q, pick_ok_i, pick_bank_i, pick_second_i, 1'b0);
    end else begin
      wr_en_o   <= wb_second_mask_q;
      wr_lane_o <= write_lanes(wb_q, wb_ok_q, wb_bank_q, wb_second_q, 1'b1);
    end
  end

  assign wr_row_o = row_i;

  // ---------------------------------------------------------------------------
  // Address queues, pushed at the end of slot A + 3

  localparam int unsigned PUSH_W = $clog2(LANES + 1);

  logic [OUTS-1:0][PUSH_W-1:0] push_cnt;
  entry_t [OUTS-1:0][LANES-1:0] push_entry;
  entry_t [OUTS-1:0] head;
  logic [OUTS-1:0] head_vld;
  logic [OUTS-1:0] aq_pop_q;
  logic [LANES-1:0] alloc_fail;
  logic [OUTS-1:0][RANK_W-1:0] fail_count;

  logic [OUTS-1:0][LANES-1:0] push_hit;
  logic [OUTS-1:0][LANES-1:0] fail_hit;
  entry_t [LANES-1:0] wb_entry;

  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      alloc_fail[a]     = wb_q[a].wr && !wb_ok_q[a];
      wb_entry[a].dead  = !wb_ok_q[a];
      wb_entry[a].clash = wb_clash_q[a];
      wb_entry[a].bank  = wb_bank_q[a];
      wb_entry[a].row   = wb_second_q[a] ? row_i[wb_bank_q[a]] : first_row_q[wb_bank_q[a]];
      wb_entry[a].cls   = wb_q[a].cls;
      wb_entry[a].plan  = wb_q[a].plan;
      for (int d = 0; d < OUTS; d++) begin
        push_hit[d][a] = wb_q[a].wr && (wb_q[a].out == OUT_W'(d));
        fail_hit[d][a] = alloc_fail[a] && (wb_q[a].out == OUT_W'(d));
      end
    end
  end

  // Place each write at its rank, which is unique within its output
  always_comb begin
    push_entry = '0;
    for (int d = 0; d < OUTS; d++) begin
      push_cnt[d]   = PUSH_W'(count_lanes(push_hit[d]));
      fail_count[d] = count_lanes(fail_hit[d]);
      for (int r = 0; r < LANES; r++) begin
        for (int a = 0; a < LANES; a++) begin
          if (push_hit[d][a] && (wb_q[a].rank[LANE_W-1:0] == LANE_W'(r))) begin
            push_entry[d][r] |= wb_entry[a];
          end
        end
      end
    end
  end

  always_comb begin
    for (int d = 0; d < OUTS; d++) begin
      aq_push_cnt_o[d] = push_cnt[d];
      aq_pop_o[d]      = aq_pop_q[d];
      head[d]          = entry_t'(aq_head_i[d]);
      head_vld[d]      = aq_head_vld_i[d];
      for (int r = 0; r < LANES; r++) begin
        aq_push_entry_o[d][r] = push_entry[d][r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read scheduler, phase 0 of slot R

  logic [OUTS-1:0] planned_q;
  logic [OUTS-1:0] rd_vld_q;
  logic [OUTS-1:0][BANK_W-1:0] rd_bank_q;
  logic [OUTS-1:0][ROW_W-1:0] rd_row_q;
  logic [OUTS-1:0][CLS_W-1:0] rd_cls_q;
  logic [OUTS-1:0] rd_vld;
  logic [OUTS-1:0] pop;
  logic [OUTS-1:0] leave;
  logic [OUTS-1:0] leave_q;
  logic [OUTS-1:0][OCC_W-1:0] occ_q;

  logic [OUTS-1:0] plan_dead;
  logic [OUTS-1:0] plan_due;
  logic [OUTS-1:0] plan_rd;
  logic [OUTS-1:0] spare_dead;
  logic [OUTS-1:0] spare_req;
  logic [OUTS-1:0] spare_rd;
  logic [OUTS-1:0][OUT_W-1:0] turn;
  logic [BANKS-1:0] plan_taken;

  // Planned reads own their bank cycle
  always_comb begin
    plan_taken = wb_second_mask_q;
    for (int d = 0; d < OUTS; d++) begin
      plan_dead[d] = planned_q[d] && head_vld[d] && head[d].dead;
      plan_due[d]  = planned_q[d] && head_vld[d] && !head[d].dead && head[d].plan == slot_now;
      plan_rd[d]   = plan_due[d] && eg_rdy_i[d] && !head[d].clash;
      if (plan_rd[d]) begin
        plan_taken[head[d].bank] = 1'b1;
      end
    end
  end

  // Outputs off the plan take spare bank cycles, starting from a rotating output
  // Each request is compared with those earlier in the turn, so the outcome
  // is that of a scan in turn order without its serial chain.
  always_comb begin
    for (int d = 0; d < OUTS; d++) begin
      turn[d] = OUT_W'(d) - tb_i.slot[OUT_W-1:0];
      spare_dead[d] = !planned_q[d] && head_vld[d] && head[d].dead;
      spare_req[d]  = !planned_q[d] && head_vld[d] && !head[d].dead && eg_rdy_i[d] &&
          !plan_taken[head[d].bank];
    end
    for (int d = 0; d < OUTS; d++) begin
      logic beaten;
      beaten = 1'b0;
      for (int e = 0; e < OUTS; e++) begin
        beaten |= spare_req[e] && (turn[e] < turn[d]) && (head[e].bank == head[d].bank);
      end
      spare_rd[d] = spare_req[d] && !beaten;
    end
    rd_vld = plan_rd | spare_rd;
    pop    = plan_dead | plan_rd | spare_dead | spare_rd;
    leave  = plan_dead | (plan_due & ~plan_rd);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_vld_q  <= '0;
      rd_bank_q <= '0;
      rd_row_q  <= '0;
      rd_cls_q  <= '0;
      aq_pop_q  <= '0;
      leave_q   <= '0;
    end else if (phase0) begin
      rd_vld_q <= rd_vld;
      aq_pop_q <= pop;
      leave_q  <= leave;
      for (int d = 0; d < OUTS; d++) begin
        rd_bank_q[d] <= head[d].bank;
        rd_row_q[d]  <= head[d].row;
        rd_cls_q[d]  <= head[d].cls;
      end
    end else begin
      rd_vld_q <= '0;
      aq_pop_q <= '0;
      leave_q  <= '0;
    end
  end

  // Bank reads in phase 1 of slot R, and the rows go back to their banks
  always_comb begin
    rd_en_o        = '0;
    rd_row_o       = '0;
    row_push_o     = '0;
    row_push_row_o = '0;
    for (int d = 0; d < OUTS; d++) begin
      if (rd_vld_q[d]) begin
        rd_en_o[rd_bank_q[d]]        = 1'b1;
        rd_row_o[rd_bank_q[d]]       = rd_row_q[d];
        row_push_o[rd_bank_q[d]]     = 1'b1;
        row_push_row_o[rd_bank_q[d]] = rd_row_q[d];
      end
    end
  end

  assign read_free_o   = row_push_o;
  assign rd_out_vld_o  = rd_vld_q;
  assign rd_out_bank_o = rd_bank_q;
  assign rd_out_cls_o  = rd_cls_q;

  // ---------------------------------------------------------------------------
  // Occupancy, plan state and status per output

  logic [OUTS-1:0][4:0] freed_acc_q;
  logic [OUTS-1:0][4:0] freed_now;
  logic [OUTS-1:0][RUN_W-1:0] stall_run_q;
  logic [OUTS-1:0] stall_seen_q;
  logic [OUTS-1:0] stalled;

  // Count the slots since the egress was last ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_run_q <= '0;
    end else if (phase0) begin
      for (int d = 0; d < OUTS; d++) begin
        if (eg_rdy_i[d]) begin
          stall_run_q[d] <= '0;
        end else if (32'(stall_run_q[d]) < STALL_SLOTS) begin
          stall_run_q[d] <= stall_run_q[d] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int d = 0; d < OUTS; d++) begin
      stalled[d] = 32'(stall_run_q[d]) == STALL_SLOTS;
    end
  end

  always_comb begin
    for (int d = 0; d < OUTS; d++) begin
      freed_now[d] = 5'(rd_vld_q[d]) + (slot_end ? 5'(in_freed[d]) + 5'(fail_count[d]) : 5'd0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q        <= '0;
      planned_q    <= '1;
      rejoin_q     <= '0;
      stall_seen_q <= '0;
      freed_acc_q  <= '0;
      status_o     <= '0;
    end else begin
      for (int d = 0; d < OUTS; d++) begin
        occ_q[d] <= occ_q[d] + (slot_end ? OCC_W'(arr_count[d]) - OCC_W'(fail_count[d]) : '0)
            - OCC_W'(rd_vld_q[d]);
      end
      if (slot_end) begin
        freed_acc_q <= '0;
        for (int d = 0; d < OUTS; d++) begin
          if (arr_count[d] != '0) begin
            rejoin_q[d] <= 1'b0;
          end
          if (stalled[d]) begin
            stall_seen_q[d] <= 1'b1;
          end
          if (leave_q[d]) begin
            planned_q[d] <= 1'b0;
          end else if (!planned_q[d] && occ_q[d] == '0) begin
            planned_q[d]    <= 1'b1;
            rejoin_q[d]     <= arr_count[d] == '0 && (stall_seen_q[d] || stalled[d]);
            stall_seen_q[d] <= 1'b0;
          end
          status_o[d].freed <= 4'(freed_acc_q[d] + freed_now[d]);
          status_o[d].empty <= (occ_q[d] == '0);
          status_o[d].stop  <= !planned_q[d] && (occ_q[d] != '0);
        end
      end else begin
        for (int d = 0; d < OUTS; d++) begin
          freed_acc_q[d] <= freed_acc_q[d] + freed_now[d];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events, summed over the slot

  typedef struct packed {
    logic [EV_W+1:0] corr;
    logic [EV_W+1:0] uncorr;
    logic [EV_W+1:0] hdr_drop;
    logic [EV_W+1:0] void_drop;
    logic [EV_W+1:0] mismatch;
    logic            fatal;
  } ev_sum_t;

  ev_sum_t ev_acc_q;
  ev_sum_t ev_now;
  ev_sum_t ev_total;

  function automatic logic [EV_W-1:0] saturate(input logic [EV_W+1:0] value);
    return (value > (EV_W + 2)'(15)) ? EV_W'(15) : value[EV_W-1:0];
  endfunction

  localparam int unsigned FLAGS = LANES + BANKS + 2 * OUTS;

  // Add up event flags in a balanced tree
  function automatic logic [EV_W+1:0] count_flags(input logic [FLAGS-1:0] flags);
    logic [FLAGS-1:0][EV_W+1:0] sum;
    for (int i = 0; i < FLAGS; i++) begin
      sum[i] = (EV_W + 2)'(flags[i]);
    end
    for (int span = 1; span < FLAGS; span = span * 2) begin
      for (int i = 0; i + span < FLAGS; i = i + 2 * span) begin
        sum[i] = sum[i] + sum[i+span];
      end
    end
    return sum[0];
  endfunction

  // Event flags of one cycle
  typedef struct packed {
    logic [FLAGS-1:0]      corr;
    logic [OUTS-1:0]       uncorr;
    logic [LANES+OUTS-1:0] hdr_drop;
    logic [LANES-1:0]      void_drop;
    logic [OUTS-1:0]       mismatch;
    logic                  fatal;
  } ev_flags_t;

  logic      [LANES-1:0] arr_corr;
  logic      [LANES-1:0] arr_void;
  logic      [LANES-1:0] arr_hdr_drop;
  logic      [LANES-1:0] arr_fatal;
  ev_flags_t             ev_flags;
  ev_flags_t             ev_flags_q;

  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      arr_corr[a] = slot_end && hd_corr_q[a];
      arr_void[a] = slot_end && (kind[a] == ARR_VOID);
      arr_hdr_drop[a] = slot_end && (kind[a] == ARR_ROUTE_BAD || kind[a] == ARR_MODULE_BAD ||
                                     kind[a] == ARR_META_BAD);
      arr_fatal[a]    = slot_end && ((kind[a] == ARR_ROUTE_BAD) || (kind[a] == ARR_MODULE_BAD) ||
                                     alloc_fail[a]);
    end
    ev_flags.corr      = {arr_corr, row_corr_i, aq_corr_i, chk_corr_i};
    ev_flags.uncorr    = chk_uncorr_i;
    ev_flags.hdr_drop  = {arr_hdr_drop, chk_hdr_drop_i};
    ev_flags.void_drop = arr_void;
    ev_flags.mismatch  = chk_mismatch_i;
    ev_flags.fatal     = |arr_fatal || |row_fatal_i || |aq_fatal_i;
  end

  // Register the flags before adding them up
  // The address-queue and free-row flags come straight from their RAMs and
  // the phase, so counting them in the same cycle misses the clock in the
  // output module. A flag of phase 1 is therefore reported one slot later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_flags_q <= '0;
    end else begin
      ev_flags_q <= ev_flags;
    end
  end

  always_comb begin
    ev_now.corr        = count_flags(ev_flags_q.corr);
    ev_now.uncorr      = count_flags(FLAGS'(ev_flags_q.uncorr));
    ev_now.hdr_drop    = count_flags(FLAGS'(ev_flags_q.hdr_drop));
    ev_now.void_drop   = count_flags(FLAGS'(ev_flags_q.void_drop));
    ev_now.mismatch    = count_flags(FLAGS'(ev_flags_q.mismatch));
    ev_now.fatal       = ev_flags_q.fatal;

    ev_total.corr      = ev_acc_q.corr + ev_now.corr;
    ev_total.uncorr    = ev_acc_q.uncorr + ev_now.uncorr;
    ev_total.hdr_drop  = ev_acc_q.hdr_drop + ev_now.hdr_drop;
    ev_total.void_drop = ev_acc_q.void_drop + ev_now.void_drop;
    ev_total.mismatch  = ev_acc_q.mismatch + ev_now.mismatch;
    ev_total.fatal     = ev_acc_q.fatal | ev_now.fatal;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_acc_q <= '0;
      ev_o     <= '0;
    end else if (slot_end) begin
      ev_acc_q        <= '0;
      ev_o.ecc_corr   <= saturate(ev_total.corr);
      ev_o.ecc_uncorr <= saturate(ev_total.uncorr);
      ev_o.hdr_drop   <= saturate(ev_total.hdr_drop);
      ev_o.void_drop  <= saturate(ev_total.void_drop);
      ev_o.q_mismatch <= saturate(ev_total.mismatch);
      ev_o.plane_err  <= '0;
      ev_o.fatal      <= ev_total.fatal;
    end else begin
      ev_acc_q <= ev_total;
    end
  end

`ifndef SYNTHESIS
  // The allocator works on exactly the lanes of slot A
  a_pick_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_end |-> pick_wr_i == s2_wr)
  else $error("msf_om_ctrl: allocator lanes out of step");

  a_pick_plans :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_end |-> pick_plan_i == s2_plan)
  else $error("msf_om_ctrl: allocator plans out of step");

  for (genvar d = 0; d < OUTS; d++) begin : g_out_chk
    a_plan_not_missed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        phase0 && planned_q[d] && head_vld[d] && !head[d].dead
        |-> head[d].plan - slot_now < plan_t'(CFG.credit_cap_max + LANES + EARLIEST + 1 + REJOIN_LEAD))
    else $error("msf_om_ctrl: output %0d holds a planned cell past its slot", d);

    a_ahead_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(ahead_q[d]) <= CFG.credit_cap_max + LANES + REJOIN_LEAD)
    else $error("msf_om_ctrl: output %0d planned beyond its credit window", d);

    a_occ_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(occ_q[d]) <= CFG.credit_cap_max)
    else $error("msf_om_ctrl: output %0d holds more cells than its credits", d);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_chk
    a_one_read_per_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !phase0 |-> $onehot0(
        rd_vld_q & bank_users(rd_bank_q, BANK_W'(b))
    ))
    else $error("msf_om_ctrl: two reads in bank %0d", b);

    a_no_read_on_second_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !phase0 |-> !(rd_en_o[b] && wr_en_o[b]))
    else $error("msf_om_ctrl: read and second write in bank %0d", b);
  end

  function automatic logic [OUTS-1:0] bank_users(input logic [OUTS-1:0][BANK_W-1:0] banks,
                                                 input logic [BANK_W-1:0] bank);
    logic [OUTS-1:0] users;
    for (int d = 0; d < OUTS; d++) users[d] = (banks[d] == bank);
    return users;
  endfunction
`endif

endmodule
