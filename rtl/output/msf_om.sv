// Output module

module msf_om
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG             = CFG_64,
    parameter  type         link_t          = msf_pkg::link_t,
    parameter  type         om_out_status_t = msf_pkg::om_out_status_t,
    parameter  type         om_ev_t         = msf_pkg::om_ev_t,
    localparam int unsigned LANES           = CFG.m,
    localparam int unsigned OUTS            = CFG.n,
    localparam int unsigned BANKS           = CFG.om_banks,
    localparam int unsigned LANE_W          = LANES > 1 ? $clog2(LANES) : 1,
    localparam int unsigned BANK_W          = BANKS > 1 ? $clog2(BANKS) : 1,
    localparam int unsigned ROW_W           = CFG.om_bank_rows > 1 ? $clog2(CFG.om_bank_rows) : 1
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

  logic  [LANES-1:0]             in_vld;
  logic  [LANES-1:0]             in_sop;
  hdr_t  [LANES-1:0]             in_hdr;
  beat_t [LANES-1:0]             in_beat;
  hdr_t  [LANES-1:0]             store_hdr;
  logic  [BANKS-1:0]             wr_en;
  logic  [BANKS-1:0][ ROW_W-1:0] wr_row;
  logic  [BANKS-1:0][LANE_W-1:0] wr_lane;
  logic  [BANKS-1:0]             rd_en;
  logic  [BANKS-1:0][ ROW_W-1:0] rd_row;
  logic  [ OUTS-1:0]             rd_out_vld;
  logic  [ OUTS-1:0][BANK_W-1:0] rd_out_bank;
  logic  [ OUTS-1:0][ CLS_W-1:0] rd_out_cls;
  logic  [ OUTS-1:0]             chk_corr;
  logic  [ OUTS-1:0]             chk_uncorr;
  logic  [ OUTS-1:0]             chk_hdr_drop;
  logic  [ OUTS-1:0]             chk_mismatch;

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
      .om_ev_t        (om_ev_t)
  ) u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .om_idx_i      (om_idx_i),
      .tb_i          (tb_i),
      .in_vld_i      (in_vld),
      .in_sop_i      (in_sop),
      .in_hdr_i      (in_hdr),
      .store_hdr_o   (store_hdr),
      .wr_en_o       (wr_en),
      .wr_row_o      (wr_row),
      .wr_lane_o     (wr_lane),
      .rd_en_o       (rd_en),
      .rd_row_o      (rd_row),
      .rd_out_vld_o  (rd_out_vld),
      .rd_out_bank_o (rd_out_bank),
      .rd_out_cls_o  (rd_out_cls),
      .chk_corr_i    (chk_corr),
      .chk_uncorr_i  (chk_uncorr),
      .chk_hdr_drop_i(chk_hdr_drop),
      .chk_mismatch_i(chk_mismatch),
      .eg_rdy_i      (eg_rdy_i),
      .status_o      (status_o),
      .ev_o          (ev_o)
  );

  msf_om_data #(
      .CFG   (CFG),
      .link_t(link_t)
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

endmodule
