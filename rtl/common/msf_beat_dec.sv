// Beat decoder

module msf_beat_dec
  import msf_pkg::*;
(
    input  beat_t                   beat_i,
    output logic  [BEAT_DATA_W-1:0] data_o,
    output beat_t                   beat_o,
    output logic                    corr_o,
    output logic                    uncorr_o
);

  logic [WORDS_PER_BEAT-1:0] corr;
  logic [WORDS_PER_BEAT-1:0] uncorr;

  for (genvar w = 0; w < WORDS_PER_BEAT; w++) begin : g_word
    logic [WORD_W-1:0] data;
    logic [WORD_CW_W-1:0] cw_fixed;

    msf_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .cw_i    (beat_i[w]),
        .data_o  (data),
        .corr_o  (corr[w]),
        .uncorr_o(uncorr[w])
    );

    msf_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data_i(data),
        .cw_o  (cw_fixed)
    );

    // Pass an uncorrectable word on unchanged so later stages still see the error
    assign beat_o[w] = uncorr[w] ? beat_i[w] : cw_fixed;
    assign data_o[w*WORD_W+:WORD_W] = data;
  end

  assign corr_o   = |corr;
  assign uncorr_o = |uncorr;

endmodule
