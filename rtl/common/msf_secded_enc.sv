// SECDED encoder

module msf_secded_enc
  import msf_pkg::*;
  import msf_secded_pkg::*;
#(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CHK_W  = secded_chk_w(DATA_W),
    localparam int unsigned CW_W   = DATA_W + CHK_W
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [  CW_W-1:0] cw_o
);

  localparam int unsigned HAM_W = CHK_W - 1;

  logic [HAM_W-1:0][DATA_W-1:0] covered;
  logic [HAM_W-1:0] ham;
  logic par;

  // Select the data bits under each Hamming check
  for (genvar j = 0; j < DATA_W; j++) begin : g_col
    localparam int unsigned Pos = secded_pos(j);
    for (genvar i = 0; i < HAM_W; i++) begin : g_row
      assign covered[i][j] = Pos[i] ? data_i[j] : 1'b0;
    end
  end

  for (genvar i = 0; i < HAM_W; i++) begin : g_ham
    assign ham[i] = ^covered[i];
  end

  // Overall parity over data and Hamming bits
  assign par  = ^{data_i, ham};

  assign cw_o = {data_i, par, ham};

endmodule
