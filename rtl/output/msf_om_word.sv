// Output module data word slice

module msf_om_word
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG  = CFG_64,
    parameter  bit          LATE = 1'b0,
    localparam int unsigned OUTS = CFG.n
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           slot_end_i,
    // Read word per output in phase 0 of slot R + 1, valid flags from its phase 1
    input  logic [OUTS-1:0]                raw_vld_i,
    input  logic [OUTS-1:0][WORD_CW_W-1:0] raw_i,
    // Corrected word per output in its beat's cycle of slot R + 2, else zero
    output logic [OUTS-1:0][WORD_CW_W-1:0] word_o,
    // Check results in phase 1 of slot R + 1
    output logic [OUTS-1:0]                corr_o,
    output logic [OUTS-1:0]                uncorr_o
);

  logic [OUTS-1:0]                raw_vld;
  logic [OUTS-1:0][WORD_CW_W-1:0] raw;

  assign raw_vld = raw_vld_i;

  // Register the read word at the end of phase 0
  always_ff @(posedge clk_i) begin
    if (!slot_end_i) begin
      raw <= raw_i;
    end
  end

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
