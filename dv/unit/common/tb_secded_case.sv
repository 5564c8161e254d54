// SECDED exhaustive flip test for one width

module tb_secded_case
  import msf_pkg::*;
#(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned SINGLE_WORDS = 64,
    parameter int unsigned DOUBLE_WORDS = 16
) (
    output logic done_o
);

  localparam int unsigned CHK_W = secded_chk_w(DATA_W);
  localparam int unsigned HAM_W = CHK_W - 1;
  localparam int unsigned CW_W = DATA_W + CHK_W;
  localparam int unsigned MAX_POS = 2 * DATA_W + 16;

  logic [DATA_W-1:0] data;
  logic [  CW_W-1:0] cw_enc;
  logic [  CW_W-1:0] cw_rx;
  logic [DATA_W-1:0] data_dec;
  logic              corr;
  logic              uncorr;

  msf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(data),
      .cw_o  (cw_enc)
  );

  msf_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .cw_i    (cw_rx),
      .data_o  (data_dec),
      .corr_o  (corr),
      .uncorr_o(uncorr)
  );

  // Reference encoder in the textbook position order
  function automatic logic [CW_W-1:0] ref_encode(input logic [DATA_W-1:0] d);
    logic [MAX_POS-1:0] by_pos;
    logic [HAM_W-1:0] ham;
    int unsigned j;
    int unsigned last;
    by_pos = '0;
    ham = '0;
    j = 0;
    last = 0;
    for (int unsigned p = 1; j < DATA_W; p++) begin
      if ((p & (p - 1)) != 0) begin
        by_pos[p] = d[j];
        j++;
        last = p;
      end
    end
    for (int unsigned i = 0; i < HAM_W; i++) begin
      for (int unsigned p = 1; p <= last; p++) begin
        if (((p >> i) & 1) != 0) ham[i] ^= by_pos[p];
      end
    end
    return {d, ^{d, ham}, ham};
  endfunction

  function automatic logic [DATA_W-1:0] random_word(input int unsigned pattern);
    logic [DATA_W-1:0] w;
    w = '0;
    case (pattern)
      0: w = '0;
      1: w = '1;
      default: begin
        for (int unsigned b = 0; b < DATA_W; b += 32) w = DATA_W'({w, $urandom()});
      end
    endcase
    return w;
  endfunction

  int unsigned checks;

  task automatic check_clean(input logic [DATA_W-1:0] d);
    data = d;
    #1;
    if (cw_enc !== ref_encode(d)) begin
      $fatal(1, "secded %0d: encoding of %h is %h, expected %h", DATA_W, d, cw_enc, ref_encode(d));
    end
    cw_rx = cw_enc;
    #1;
    if (data_dec !== d || corr || uncorr) begin
      $fatal(1, "secded %0d: clean word %h decoded as %h corr %b uncorr %b", DATA_W, d, data_dec,
             corr, uncorr);
    end
    checks++;
  endtask

  task automatic check_single(input logic [DATA_W-1:0] d);
    logic [CW_W-1:0] good;
    good = ref_encode(d);
    for (int unsigned a = 0; a < CW_W; a++) begin
      cw_rx = good ^ (CW_W'(1) << a);
      #1;
      if (data_dec !== d || !corr || uncorr) begin
        $fatal(1, "secded %0d: flip of bit %0d in %h gave %h corr %b uncorr %b", DATA_W, a, good,
               data_dec, corr, uncorr);
      end
      checks++;
    end
  endtask

  task automatic check_double(input logic [DATA_W-1:0] d);
    logic [CW_W-1:0] good;
    good = ref_encode(d);
    for (int unsigned a = 0; a < CW_W; a++) begin
      for (int unsigned b = a + 1; b < CW_W; b++) begin
        cw_rx = good ^ (CW_W'(1) << a) ^ (CW_W'(1) << b);
        #1;
        if (!uncorr || corr) begin
          $fatal(1, "secded %0d: flips of bits %0d and %0d in %h gave corr %b uncorr %b", DATA_W,
                 a, b, good, corr, uncorr);
        end
        checks++;
      end
    end
  endtask

  initial begin
    done_o = 1'b0;
    checks = 0;
    data   = '0;
    cw_rx  = '0;
    #1;

    // Idle links carry all-zero codewords
    if (cw_enc !== '0) $fatal(1, "secded %0d: zero data encodes to %h", DATA_W, cw_enc);

    // Run clean, single and double cases on fixed and random words
    for (int unsigned w = 0; w < SINGLE_WORDS; w++) begin
      logic [DATA_W-1:0] d;
      d = random_word(w);
      check_clean(d);
      check_single(d);
      if (w < DOUBLE_WORDS) check_double(d);
    end

    $display("secded %0d: %0d data + %0d check bits, %0d cases passed", DATA_W, DATA_W, CHK_W,
             checks);
    done_o = 1'b1;
  end

endmodule
