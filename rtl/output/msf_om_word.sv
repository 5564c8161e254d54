// Output module data word slice

module msf_om_word
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_64,
    parameter  bit          LATE   = 1'b0,
    parameter  int unsigned ROWS   = CFG.om_bank_rows > (CFG.n * CFG.credit_cap_max + CFG.om_banks - 2 * CFG.m + 1) /
        (CFG.om_banks - CFG.m + 1) ? CFG.om_bank_rows :
        (CFG.n * CFG.credit_cap_max + CFG.om_banks - 2 * CFG.m + 1) / (CFG.om_banks - CFG.m + 1),
    localparam int unsigned LANES  = CFG.m,
    localparam int unsigned OUTS   = CFG.n,
    localparam int unsigned BANKS  = CFG.om_banks,
    localparam int unsigned LANE_W = LANES > 1 ? $clog2(LANES) : 1,
    localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1,
    localparam int unsigned ROW_W  = ROWS > 1 ? $clog2(ROWS) : 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                slot_end_i,
    input  logic [LANES-1:0][WORD_CW_W-1:0]     in_i,
    input  logic [BANKS-1:0]                    wr_en_i,
    input  logic [BANKS-1:0][    ROW_W-1:0]     wr_row_i,
    input  logic [BANKS-1:0][   LANE_W-1:0]     wr_lane_i,
    input  logic [BANKS-1:0]                    rd_en_i,
    input  logic [BANKS-1:0][    ROW_W-1:0]     rd_row_i,
    input  logic [ OUTS-1:0]                    rd_out_vld_i,
    input  logic [ OUTS-1:0][   BANK_W-1:0]     rd_out_bank_i,
    // Corrected word per output in its beat's cycle of slot R + 2, else zero
    output logic [ OUTS-1:0][WORD_CW_W-1:0]     word_o,
    // Check results in phase 1 of slot R + 1
    output logic [ OUTS-1:0]                    corr_o,
    output logic [ OUTS-1:0]                    uncorr_o
);

  logic [OUTS-1:0]                raw_vld;
  logic [OUTS-1:0][WORD_CW_W-1:0] raw;

  msf_om_slice #(
      .CFG  (CFG),
      .WIDTH(WORD_CW_W),
      .LATE (LATE),
      .ROWS (ROWS)
  ) u_slice (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_end_i   (slot_end_i),
      .in_i         (in_i),
      .wr_en_i      (wr_en_i),
      .wr_row_i     (wr_row_i),
      .wr_lane_i    (wr_lane_i),
      .rd_en_i      (rd_en_i),
      .rd_row_i     (rd_row_i),
      .rd_out_vld_i (rd_out_vld_i),
      .rd_out_bank_i(rd_out_bank_i),
      .raw_vld_o    (raw_vld),
      .raw_o        (raw)
  );

  // Correct each output's word in phase 1 of slot R + 1
  for (genvar d = 0; d < OUTS; d++) begin : g_out
    logic [   WORD_W-1:0] data;
    logic [WORD_CW_W-1:0] fixed;
    logic                 corr;
    logic                 uncorr;

    msf_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .cw_i    (raw[d]),
        .data_o  (data),
        .corr_o  (corr),
        .uncorr_o(uncorr)
    );

    msf_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data_i(data),
        .cw_o  (fixed)
    );

    logic [WORD_CW_W-1:0] word;
    logic [WORD_CW_W-1:0] late_q;

    // Pass an uncorrectable word on unchanged so later stages still see the error
    assign word = uncorr ? raw[d] : fixed;

    // Drive the word in its own beat's cycle and zero in the other
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        word_o[d] <= '0;
        late_q    <= '0;
      end else if (slot_end_i) begin
        word_o[d] <= LATE ? '0 : word;
        late_q    <= word;
      end else begin
        word_o[d] <= LATE ? late_q : '0;
      end
    end

    assign corr_o[d]   = raw_vld[d] && corr;
    assign uncorr_o[d] = raw_vld[d] && uncorr;
  end

`ifndef SYNTHESIS
  for (genvar d = 0; d < OUTS; d++) begin : g_out_chk
    a_read_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) raw_vld[d] |-> !$isunknown(raw[d]))
    else $error("msf_om_word: output %0d read an unwritten row", d);
  end
`endif

endmodule
