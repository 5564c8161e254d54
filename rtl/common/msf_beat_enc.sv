// Beat encoder

module msf_beat_enc
  import msf_pkg::*;
(
    input  logic  [BEAT_DATA_W-1:0] data_i,
    output beat_t                   beat_o
);

  for (genvar w = 0; w < WORDS_PER_BEAT; w++) begin : g_word
    msf_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data_i(data_i[w*WORD_W+:WORD_W]),
        .cw_o  (beat_o[w])
    );
  end

endmodule
