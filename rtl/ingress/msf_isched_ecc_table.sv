// Scheduler table with SECDED

module msf_isched_ecc_table
  import msf_pkg::*;
#(
    parameter  int unsigned WIDTH  = 11,
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned READS  = 1,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                          clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [ READS-1:0]             re_i,
    input  logic [ READS-1:0][ADDR_W-1:0] raddr_i,
    output logic [ READS-1:0][ WIDTH-1:0] rdata_o,
    output logic [ READS-1:0]             corr_o,
    output logic [ READS-1:0]             uncorr_o,
    input  logic                          we_i,
    input  logic [ADDR_W-1:0]             waddr_i,
    input  logic [ WIDTH-1:0]             wdata_i
);

  // Code wide rows in 64-bit segments
  localparam int unsigned SEG_W = WIDTH > WORD_W ? WORD_W : WIDTH;
  localparam int unsigned SEGS = WIDTH / SEG_W;
  localparam int unsigned SEG_CW_W = SEG_W + secded_chk_w(SEG_W);
  localparam int unsigned CW_W = SEGS * SEG_CW_W;

  logic [ CW_W-1:0]           wcw;
  logic [ CW_W-1:0]           fwd_cw_q;
  logic [READS-1:0]           fwd_q;
  logic [READS-1:0]           rd_vld_q;
  logic [READS-1:0][CW_W-1:0] ram_cw;
  logic [READS-1:0][CW_W-1:0] rd_cw;
  logic [READS-1:0][SEGS-1:0] seg_corr;
  logic [READS-1:0][SEGS-1:0] seg_uncorr;

  // Encode every segment of the write
  for (genvar s = 0; s < SEGS; s++) begin : g_enc
    msf_secded_enc #(
        .DATA_W(SEG_W)
    ) u_enc (
        .data_i(wdata_i[s*SEG_W+:SEG_W]),
        .cw_o  (wcw[s*SEG_CW_W+:SEG_CW_W])
    );
  end

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      fwd_cw_q <= wcw;
    end
  end

  // Keep one RAM copy per read port, all written alike
  for (genvar r = 0; r < READS; r++) begin : g_copy
    msf_ram_1r1w #(
        .WIDTH     (CW_W),
        .DEPTH     (DEPTH),
        .WDATA_FALL(1'b0),
        .WADDR_FALL(1'b1),
        .WEN_FALL  (1'b0)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (re_i[r]),
        .raddr_i(raddr_i[r]),
        .rdata_o(ram_cw[r]),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wcw)
    );

    // Forward a write of the read cycle, which the RAM returns as old data
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fwd_q[r]    <= 1'b0;
        rd_vld_q[r] <= 1'b0;
      end else begin
        rd_vld_q[r] <= re_i[r];
        if (re_i[r]) begin
          fwd_q[r] <= we_i && (waddr_i == raddr_i[r]);
        end
      end
    end

    assign rd_cw[r] = fwd_q[r] ? fwd_cw_q : ram_cw[r];

    // Correct every segment of the read
    for (genvar s = 0; s < SEGS; s++) begin : g_dec
      msf_secded_dec #(
          .DATA_W(SEG_W)
      ) u_dec (
          .cw_i    (rd_cw[r][s*SEG_CW_W+:SEG_CW_W]),
          .data_o  (rdata_o[r][s*SEG_W+:SEG_W]),
          .corr_o  (seg_corr[r][s]),
          .uncorr_o(seg_uncorr[r][s])
      );
    end

    assign corr_o[r]   = rd_vld_q[r] && |seg_corr[r];
    assign uncorr_o[r] = rd_vld_q[r] && |seg_uncorr[r];
  end

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH % SEG_W == 0)
    else $fatal(1, "msf_isched_ecc_table: width %0d is not a multiple of %0d", WIDTH, SEG_W);
  end

  a_wdata_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> !$isunknown(wdata_i))
  else $error("msf_isched_ecc_table: unknown write data");
`endif

endmodule
