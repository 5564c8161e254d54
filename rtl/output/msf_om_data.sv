// Output module bank-side block

module msf_om_data
  import msf_pkg::*;
#(
    parameter cfg_t CFG = CFG_64,
    parameter type link_t = msf_pkg::link_t,
    parameter  int unsigned ROWS   = CFG.om_bank_rows > (CFG.n * CFG.credit_cap_max + CFG.om_banks - 2 * CFG.m + 1) /
        (CFG.om_banks - CFG.m + 1) ? CFG.om_bank_rows :
        (CFG.n * CFG.credit_cap_max + CFG.om_banks - 2 * CFG.m + 1) / (CFG.om_banks - CFG.m + 1),
    localparam int unsigned LANES = CFG.m,
    localparam int unsigned OUTS = CFG.n,
    localparam int unsigned BANKS = CFG.om_banks,
    localparam int unsigned LANE_W = LANES > 1 ? $clog2(LANES) : 1,
    localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1,
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1,
    localparam int unsigned WORDS = 2 * WORDS_PER_BEAT
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic  [MOD_W-1:0]             om_idx_i,
    input  logic                          slot_end_i,
    input  beat_t [LANES-1:0]             in_beat_i,
    input  hdr_t  [LANES-1:0]             store_hdr_i,
    input  logic  [BANKS-1:0]             wr_en_i,
    input  logic  [BANKS-1:0][ ROW_W-1:0] wr_row_i,
    input  logic  [BANKS-1:0][LANE_W-1:0] wr_lane_i,
    input  logic  [BANKS-1:0]             rd_en_i,
    input  logic  [BANKS-1:0][ ROW_W-1:0] rd_row_i,
    input  logic  [ OUTS-1:0]             rd_out_vld_i,
    input  logic  [ OUTS-1:0][BANK_W-1:0] rd_out_bank_i,
    input  logic  [ OUTS-1:0][ CLS_W-1:0] rd_out_cls_i,
    output link_t [ OUTS-1:0]             eg_o,
    output logic  [ OUTS-1:0]             chk_corr_o,
    output logic  [ OUTS-1:0]             chk_uncorr_o,
    output logic  [ OUTS-1:0]             chk_hdr_drop_o,
    output logic  [ OUTS-1:0]             chk_mismatch_o
);

  localparam int unsigned HALF_W = WORD_CW_W / 2;
  localparam int unsigned HDR_LOW_W = HDR_W / 2;
  localparam int unsigned HDR_HIGH_W = HDR_W - HDR_LOW_W;

  logic [WORDS-1:0][      OUTS-1:0][WORD_CW_W-1:0] word;
  logic [WORDS-1:0][      OUTS-1:0]                word_corr;
  logic [WORDS-1:0][      OUTS-1:0]                word_uncorr;
  logic [ OUTS-1:0][     WORDS-1:0]                out_corr;
  logic [ OUTS-1:0][     WORDS-1:0]                out_uncorr;
  logic [ OUTS-1:0]                                raw_vld;
  hdr_t [ OUTS-1:0]                                raw_hdr;
  logic [ OUTS-1:0]                                eg_vld;
  logic [ OUTS-1:0]                                eg_sop;
  hdr_t [ OUTS-1:0]                                eg_hdr;

  // Store the header in two slices, written with the second beat
  logic [LANES-1:0][ HDR_LOW_W-1:0]                hdr_low;
  logic [LANES-1:0][HDR_HIGH_W-1:0]                hdr_high;
  logic [ OUTS-1:0][ HDR_LOW_W-1:0]                raw_low;
  logic [ OUTS-1:0][HDR_HIGH_W-1:0]                raw_high;

  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      {hdr_high[a], hdr_low[a]} = store_hdr_i[a];
    end
    for (int d = 0; d < OUTS; d++) begin
      raw_hdr[d] = {raw_high[d], raw_low[d]};
    end
  end

  msf_om_slice #(
      .CFG  (CFG),
      .WIDTH(HDR_LOW_W),
      .LATE (1'b1),
      .ROWS (ROWS)
  ) u_hdr_low (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_end_i   (slot_end_i),
      .in_i         (hdr_low),
      .wr_en_i      (wr_en_i),
      .wr_row_i     (wr_row_i),
      .wr_lane_i    (wr_lane_i),
      .rd_en_i      (rd_en_i),
      .rd_row_i     (rd_row_i),
      .rd_out_vld_i (rd_out_vld_i),
      .rd_out_bank_i(rd_out_bank_i),
      .raw_vld_o    (raw_vld),
      .raw_o        (raw_low)
  );

  // Every slice sees the same reads, so the valid flags of one serve all
  // verilator lint_off PINCONNECTEMPTY
  msf_om_slice #(
      .CFG  (CFG),
      .WIDTH(HDR_HIGH_W),
      .LATE (1'b1),
      .ROWS (ROWS)
  ) u_hdr_high (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_end_i   (slot_end_i),
      .in_i         (hdr_high),
      .wr_en_i      (wr_en_i),
      .wr_row_i     (wr_row_i),
      .wr_lane_i    (wr_lane_i),
      .rd_en_i      (rd_en_i),
      .rd_row_i     (rd_row_i),
      .rd_out_vld_i (rd_out_vld_i),
      .rd_out_bank_i(rd_out_bank_i),
      .raw_vld_o    (),
      .raw_o        (raw_high)
  );

  // Store each data word in two slices, first beat then second beat
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    localparam int unsigned Beat = w / WORDS_PER_BEAT;
    localparam int unsigned Index = w % WORDS_PER_BEAT;

    logic [1:0][LANES-1:0][HALF_W-1:0] lane_half;
    logic [1:0][OUTS-1:0][HALF_W-1:0] raw_half;
    logic [OUTS-1:0][WORD_CW_W-1:0] raw_word;

    always_comb begin
      for (int a = 0; a < LANES; a++) begin
        {lane_half[1][a], lane_half[0][a]} = in_beat_i[a][Index];
      end
      for (int d = 0; d < OUTS; d++) begin
        raw_word[d] = {raw_half[1][d], raw_half[0][d]};
      end
    end

    for (genvar h = 0; h < 2; h++) begin : g_half
      msf_om_slice #(
          .CFG  (CFG),
          .WIDTH(HALF_W),
          .LATE (Beat == 1),
          .ROWS (ROWS)
      ) u_slice (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .slot_end_i   (slot_end_i),
          .in_i         (lane_half[h]),
          .wr_en_i      (wr_en_i),
          .wr_row_i     (wr_row_i),
          .wr_lane_i    (wr_lane_i),
          .rd_en_i      (rd_en_i),
          .rd_row_i     (rd_row_i),
          .rd_out_vld_i (rd_out_vld_i),
          .rd_out_bank_i(rd_out_bank_i),
          .raw_vld_o    (),
          .raw_o        (raw_half[h])
      );
    end

    msf_om_word #(
        .CFG (CFG),
        .LATE(Beat == 1)
    ) u_word (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .slot_end_i(slot_end_i),
        .raw_vld_i (raw_vld),
        .raw_i     (raw_word),
        .word_o    (word[w]),
        .corr_o    (word_corr[w]),
        .uncorr_o  (word_uncorr[w])
    );
  end
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    for (int d = 0; d < OUTS; d++) begin
      for (int w = 0; w < WORDS; w++) begin
        out_corr[d][w]   = word_corr[w][d];
        out_uncorr[d][w] = word_uncorr[w][d];
      end
    end
  end

  msf_om_head #(
      .CFG  (CFG),
      .WORDS(WORDS)
  ) u_head (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .om_idx_i      (om_idx_i),
      .slot_end_i    (slot_end_i),
      .raw_vld_i     (raw_vld),
      .raw_i         (raw_hdr),
      .rd_out_cls_i  (rd_out_cls_i),
      .word_corr_i   (out_corr),
      .word_uncorr_i (out_uncorr),
      .eg_vld_o      (eg_vld),
      .eg_sop_o      (eg_sop),
      .eg_hdr_o      (eg_hdr),
      .chk_corr_o    (chk_corr_o),
      .chk_uncorr_o  (chk_uncorr_o),
      .chk_hdr_drop_o(chk_hdr_drop_o),
      .chk_mismatch_o(chk_mismatch_o)
  );

  // Merge the beats, each of which is zero outside its own cycle
  always_comb begin
    for (int d = 0; d < OUTS; d++) begin
      eg_o[d].vld = eg_vld[d];
      eg_o[d].sop = eg_sop[d];
      eg_o[d].hdr = eg_hdr[d];
      for (int w = 0; w < WORDS_PER_BEAT; w++) begin
        eg_o[d].beat[w] = word[w][d] | word[WORDS_PER_BEAT+w][d];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar d = 0; d < OUTS; d++) begin : g_eg_chk
    a_beat_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) eg_vld[d] |-> !$isunknown(eg_o[d].beat))
    else $error("msf_om_data: output %0d beat unknown", d);
  end
`endif

endmodule
