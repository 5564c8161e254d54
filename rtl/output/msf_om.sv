// Output module

module msf_om
  import msf_pkg::*;
#(
    parameter cfg_t CFG = CFG_64,
    parameter type link_t = msf_pkg::link_t,
    parameter type om_out_status_t = msf_pkg::om_out_status_t,
    parameter type om_ev_t = msf_pkg::om_ev_t,
    localparam int unsigned LANES = CFG.m,
    localparam int unsigned OUTS = CFG.n,
    localparam int unsigned BANKS = CFG.om_banks,
    // Least rows per bank for which a write always finds a bank
    localparam int unsigned SAFE_ROWS       = (CFG.n * CFG.credit_cap_max + CFG.om_banks - 2 * CFG.m + 1) /
        (CFG.om_banks - CFG.m + 1),
    localparam int unsigned ROWS = CFG.om_bank_rows > SAFE_ROWS ? CFG.om_bank_rows : SAFE_ROWS,
    localparam int unsigned REJOIN_LEAD = 4 * CFG.k,
    localparam int unsigned PLAN_W = $clog2(CFG.credit_cap_max + CFG.m + 16 + REJOIN_LEAD),
    localparam int unsigned LANE_W = LANES > 1 ? $clog2(LANES) : 1,
    localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1,
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1,
    localparam int unsigned PUSH_W = $clog2(LANES + 1),
    localparam int unsigned ENTRY_W = 2 + BANK_W + ROW_W + CLS_W + PLAN_W,
    localparam int unsigned RESV_GROUPS = 2,
    localparam int unsigned GROUP_BANKS = BANKS / RESV_GROUPS
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic           [MOD_W-1:0] om_idx_i,
    input  tb_t                        tb_i,
    input  link_t          [LANES-1:0] in_i,
    output link_t          [ OUTS-1:0] eg_o,
    input  logic           [ OUTS-1:0] eg_rdy_i,
    output om_out_status_t [ OUTS-1:0] status_o,
    output om_ev_t                     ev_o
);

  logic  [LANES-1:0]                           in_vld;
  logic  [LANES-1:0]                           in_sop;
  hdr_t  [LANES-1:0]                           in_hdr;
  beat_t [LANES-1:0]                           in_beat;
  hdr_t  [LANES-1:0]                           store_hdr;

  logic  [LANES-1:0][ PLAN_W-1:0]              next_lead;
  logic  [LANES-1:0]                           arr_wr;
  logic  [LANES-1:0][ PLAN_W-1:0]              arr_plan;
  logic  [BANKS-1:0]                           read_free;
  logic  [LANES-1:0][  BANKS-1:0]              busy;
  logic  [BANKS-1:0]                           write_busy;
  logic  [LANES-1:0]                           pick_wr;
  logic  [LANES-1:0]                           pick_ok;
  logic  [LANES-1:0][ BANK_W-1:0]              pick_bank;
  logic  [LANES-1:0][  BANKS-1:0]              pick_sel;
  logic  [LANES-1:0]                           pick_second;
  logic  [LANES-1:0]                           pick_clash;
  logic  [LANES-1:0][ PLAN_W-1:0]              pick_plan;
  logic  [BANKS-1:0]                           pick_first_mask;
  logic  [BANKS-1:0]                           pick_second_mask;

  logic  [BANKS-1:0]                           row_pop;
  logic  [BANKS-1:0][  ROW_W-1:0]              row;
  logic  [BANKS-1:0]                           row_corr;
  logic  [BANKS-1:0]                           row_fatal;
  logic  [BANKS-1:0]                           row_push;
  logic  [BANKS-1:0][  ROW_W-1:0]              row_push_row;

  logic  [ OUTS-1:0][ PUSH_W-1:0]              aq_push_cnt;
  logic  [ OUTS-1:0][  LANES-1:0][ENTRY_W-1:0] aq_push_entry;
  logic  [ OUTS-1:0]                           aq_pop;
  logic  [ OUTS-1:0][ENTRY_W-1:0]              aq_head;
  logic  [ OUTS-1:0]                           aq_head_vld;
  logic  [ OUTS-1:0]                           aq_corr;
  logic  [ OUTS-1:0]                           aq_fatal;

  logic  [BANKS-1:0]                           wr_en;
  logic  [BANKS-1:0][  ROW_W-1:0]              wr_row;
  logic  [BANKS-1:0][ LANE_W-1:0]              wr_lane;
  logic  [BANKS-1:0]                           rd_en;
  logic  [BANKS-1:0][  ROW_W-1:0]              rd_row;
  logic  [ OUTS-1:0]                           rd_out_vld;
  logic  [ OUTS-1:0][ BANK_W-1:0]              rd_out_bank;
  logic  [ OUTS-1:0][  CLS_W-1:0]              rd_out_cls;
  logic  [ OUTS-1:0]                           chk_corr;
  logic  [ OUTS-1:0]                           chk_uncorr;
  logic  [ OUTS-1:0]                           chk_hdr_drop;
  logic  [ OUTS-1:0]                           chk_mismatch;

  // Split the links into header and beat
  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      in_vld[a]  = in_i[a].vld;
      in_sop[a]  = in_i[a].sop;
      in_hdr[a]  = in_i[a].hdr;
      in_beat[a] = in_i[a].beat;
    end
  end

  msf_om_ctrl #(
      .CFG            (CFG),
      .om_out_status_t(om_out_status_t),
      .om_ev_t        (om_ev_t),
      .ROWS           (ROWS),
      .REJOIN_LEAD    (REJOIN_LEAD),
      .PLAN_W         (PLAN_W),
      .ENTRY_W        (ENTRY_W)
  ) u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .om_idx_i          (om_idx_i),
      .tb_i              (tb_i),
      .in_vld_i          (in_vld),
      .in_sop_i          (in_sop),
      .in_hdr_i          (in_hdr),
      .store_hdr_o       (store_hdr),
      .next_lead_o       (next_lead),
      .arr_wr_o          (arr_wr),
      .arr_plan_o        (arr_plan),
      .read_free_o       (read_free),
      .pick_wr_i         (pick_wr),
      .pick_ok_i         (pick_ok),
      .pick_bank_i       (pick_bank),
      .pick_second_i     (pick_second),
      .pick_clash_i      (pick_clash),
      .pick_plan_i       (pick_plan),
      .pick_first_mask_i (pick_first_mask),
      .pick_second_mask_i(pick_second_mask),
      .row_i             (row),
      .row_corr_i        (row_corr),
      .row_fatal_i       (row_fatal),
      .row_push_o        (row_push),
      .row_push_row_o    (row_push_row),
      .aq_push_cnt_o     (aq_push_cnt),
      .aq_push_entry_o   (aq_push_entry),
      .aq_pop_o          (aq_pop),
      .aq_head_i         (aq_head),
      .aq_head_vld_i     (aq_head_vld),
      .aq_corr_i         (aq_corr),
      .aq_fatal_i        (aq_fatal),
      .wr_en_o           (wr_en),
      .wr_row_o          (wr_row),
      .wr_lane_o         (wr_lane),
      .rd_en_o           (rd_en),
      .rd_row_o          (rd_row),
      .rd_out_vld_o      (rd_out_vld),
      .rd_out_bank_o     (rd_out_bank),
      .rd_out_cls_o      (rd_out_cls),
      .chk_corr_i        (chk_corr),
      .chk_uncorr_i      (chk_uncorr),
      .chk_hdr_drop_i    (chk_hdr_drop),
      .chk_mismatch_i    (chk_mismatch),
      .eg_rdy_i          (eg_rdy_i),
      .status_o          (status_o),
      .ev_o              (ev_o)
  );

  // Read reservations, one block per group of banks
  for (genvar g = 0; g < RESV_GROUPS; g++) begin : g_resv
    logic [LANES-1:0][GROUP_BANKS-1:0] group_busy;

    msf_om_resv #(
        .CFG       (CFG),
        .PLAN_W    (PLAN_W),
        .FIRST_BANK(g * GROUP_BANKS),
        .NUM_BANKS (GROUP_BANKS),
        .WINDOW    (CFG.credit_cap_max + 2 * LANES + 4 + REJOIN_LEAD)
    ) u_resv (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .tb_i         (tb_i),
        .lead_i       (next_lead),
        .pick_vld_i   (pick_wr & pick_ok),
        .pick_sel_i   (pick_sel),
        .pick_second_i(pick_second),
        .pick_plan_i  (pick_plan),
        .busy_o       (group_busy),
        .write_busy_o (write_busy[g*GROUP_BANKS+:GROUP_BANKS])
    );

    always_comb begin
      for (int a = 0; a < LANES; a++) busy[a][g*GROUP_BANKS+:GROUP_BANKS] = group_busy[a];
    end
  end

  msf_om_alloc #(
      .CFG   (CFG),
      .PLAN_W(PLAN_W),
      .ROWS  (ROWS)
  ) u_alloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tb_i              (tb_i),
      .arr_wr_i          (arr_wr),
      .arr_plan_i        (arr_plan),
      .busy_i            (busy),
      .write_busy_i      (write_busy),
      .read_free_i       (read_free),
      .pick_wr_o         (pick_wr),
      .pick_ok_o         (pick_ok),
      .pick_bank_o       (pick_bank),
      .pick_sel_o        (pick_sel),
      .pick_second_o     (pick_second),
      .pick_clash_o      (pick_clash),
      .pick_plan_o       (pick_plan),
      .pick_first_mask_o (pick_first_mask),
      .pick_second_mask_o(pick_second_mask),
      .row_pop_o         (row_pop)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_rows
    msf_om_rows #(
        .CFG (CFG),
        .ROWS(ROWS)
    ) u_rows (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .pop_i     (row_pop[b]),
        .row_o     (row[b]),
        .corr_o    (row_corr[b]),
        .fatal_o   (row_fatal[b]),
        .push_i    (row_push[b]),
        .push_row_i(row_push_row[b])
    );
  end

  for (genvar d = 0; d < OUTS; d++) begin : g_aq
    msf_om_aq #(
        .CFG    (CFG),
        .ENTRY_W(ENTRY_W)
    ) u_aq (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .slot_end_i  (tb_i.ph),
        .push_cnt_i  (aq_push_cnt[d]),
        .push_entry_i(aq_push_entry[d]),
        .pop_i       (aq_pop[d]),
        .head_o      (aq_head[d]),
        .head_vld_o  (aq_head_vld[d]),
        .corr_o      (aq_corr[d]),
        .fatal_o     (aq_fatal[d])
    );
  end

  msf_om_data #(
      .CFG   (CFG),
      .link_t(link_t),
      .ROWS  (ROWS)
  ) u_data (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .om_idx_i      (om_idx_i),
      .slot_end_i    (tb_i.ph),
      .in_beat_i     (in_beat),
      .store_hdr_i   (store_hdr),
      .wr_en_i       (wr_en),
      .wr_row_i      (wr_row),
      .wr_lane_i     (wr_lane),
      .rd_en_i       (rd_en),
      .rd_row_i      (rd_row),
      .rd_out_vld_i  (rd_out_vld),
      .rd_out_bank_i (rd_out_bank),
      .rd_out_cls_i  (rd_out_cls),
      .eg_o          (eg_o),
      .chk_corr_o    (chk_corr),
      .chk_uncorr_o  (chk_uncorr),
      .chk_hdr_drop_o(chk_hdr_drop),
      .chk_mismatch_o(chk_mismatch)
  );

`ifndef SYNTHESIS
  // Every write finds a bank, and a clash only comes with a full choice
  for (genvar a = 0; a < LANES; a++) begin : g_lane_chk
    a_write_finds_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pick_wr[a] |-> pick_ok[a])
    else $error("msf_om: lane %0d found no bank with a free row", a);
  end
`endif

endmodule
