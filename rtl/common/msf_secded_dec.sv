// SECDED decoder

module msf_secded_dec
  import msf_pkg::*;
  import msf_secded_pkg::*;
#(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CHK_W  = secded_chk_w(DATA_W),
    localparam int unsigned CW_W   = DATA_W + CHK_W
) (
    input  logic [  CW_W-1:0] cw_i,
    output logic [DATA_W-1:0] data_o,
    output logic              corr_o,
    output logic              uncorr_o
);

  localparam int unsigned HAM_W = CHK_W - 1;

  logic [DATA_W-1:0]             data_rx;
  logic [ HAM_W-1:0]             ham_rx;
  logic [ HAM_W-1:0][DATA_W-1:0] covered;
  logic [ HAM_W-1:0]             syndrome;
  logic                          par_err;
  logic [DATA_W-1:0]             hit;
  logic [DATA_W-1:0]             flip;
  logic                          pos_known;

  assign data_rx = cw_i[CW_W-1-:DATA_W];
  assign ham_rx  = cw_i[HAM_W-1:0];

  // Recompute each Hamming check over the received data
  for (genvar j = 0; j < DATA_W; j++) begin : g_col
    localparam int unsigned Pos = secded_pos(j);
    for (genvar i = 0; i < HAM_W; i++) begin : g_row
      assign covered[i][j] = Pos[i] ? data_rx[j] : 1'b0;
    end
  end

  for (genvar i = 0; i < HAM_W; i++) begin : g_syn
    assign syndrome[i] = ^covered[i] ^ ham_rx[i];
  end

  assign par_err = ^cw_i;

  // Locate a single error among the data bits
  for (genvar j = 0; j < DATA_W; j++) begin : g_loc
    localparam int unsigned Pos = secded_pos(j);
    assign hit[j] = (syndrome == Pos[HAM_W-1:0]);
  end

  assign flip = par_err ? hit : '0;

  // A syndrome of zero or a power of two names a check bit
  assign pos_known = (syndrome & (syndrome - 1'b1)) == '0 || (|hit);

  assign data_o = data_rx ^ flip;
  assign corr_o = par_err & pos_known;
  assign uncorr_o = (!par_err && syndrome != '0) || (par_err && !pos_known);

endmodule
