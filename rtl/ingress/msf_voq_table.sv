// VOQ state table with SECDED and write forwarding

module msf_voq_table
  import msf_pkg::*;
#(
    parameter  int unsigned WIDTH      = 10,
    parameter  int unsigned DEPTH      = 256,
    parameter  bit          INIT_ZERO  = 1'b0,
    parameter  bit          WDATA_FALL = 1'b1,
    parameter  bit          WADDR_FALL = 1'b1,
    parameter  bit          WEN_FALL   = 1'b0,
    localparam int unsigned ADDR_W     = $clog2(DEPTH),
    localparam int unsigned CW_W       = WIDTH + secded_chk_w(WIDTH)
) (
    input  logic              clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    output logic              corr_o,
    output logic              uncorr_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  logic [  CW_W-1:0] wcw;
  logic [  CW_W-1:0] rcw;
  logic [ WIDTH-1:0] ram_data;
  logic              ram_corr;
  logic              ram_uncorr;
  logic              rd_vld_q;
  logic [ADDR_W-1:0] raddr_q;
  logic              last_we_q;
  logic [ADDR_W-1:0] last_waddr_q;
  logic [ WIDTH-1:0] last_wdata_q;
  logic              hit_live;
  logic              hit_last;
  logic              stored;

  // Encode and store
  msf_secded_enc #(
      .DATA_W(WIDTH)
  ) u_enc (
      .data_i(wdata_i),
      .cw_o  (wcw)
  );

  msf_ram_1r1w #(
      .WIDTH     (CW_W),
      .DEPTH     (DEPTH),
      .WDATA_FALL(WDATA_FALL),
      .WADDR_FALL(WADDR_FALL),
      .WEN_FALL  (WEN_FALL)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rcw),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wcw)
  );

  msf_secded_dec #(
      .DATA_W(WIDTH)
  ) u_dec (
      .cw_i    (rcw),
      .data_o  (ram_data),
      .corr_o  (ram_corr),
      .uncorr_o(ram_uncorr)
  );

  // Track the read and the previous write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_vld_q     <= 1'b0;
      raddr_q      <= '0;
      last_we_q    <= 1'b0;
      last_waddr_q <= '0;
      last_wdata_q <= '0;
    end else begin
      rd_vld_q  <= re_i;
      last_we_q <= we_i;
      if (re_i) begin
        raddr_q <= raddr_i;
      end
      if (we_i) begin
        last_waddr_q <= waddr_i;
        last_wdata_q <= wdata_i;
      end
    end
  end

  // Mark entries written since reset
  if (INIT_ZERO) begin : g_init
    logic [DEPTH-1:0] written_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q <= '0;
      end else if (we_i) begin
        written_q[waddr_i] <= 1'b1;
      end
    end

    assign stored = written_q[raddr_q];
  end else begin : g_no_init
    assign stored = 1'b1;
  end

  // Forward the writes that the RAM read missed. The RAM returns the old word
  // for a write in the issue cycle, and a write in the return cycle lands
  // after the read.
  assign hit_live = we_i && waddr_i == raddr_q;
  assign hit_last = last_we_q && last_waddr_q == raddr_q;

  always_comb begin
    rdata_o  = ram_data;
    corr_o   = 1'b0;
    uncorr_o = 1'b0;
    if (hit_live) begin
      rdata_o = wdata_i;
    end else if (hit_last) begin
      rdata_o = last_wdata_q;
    end else if (!stored) begin
      rdata_o = '0;
    end else begin
      corr_o   = rd_vld_q & ram_corr;
      uncorr_o = rd_vld_q & ram_uncorr;
    end
  end

`ifndef SYNTHESIS
  a_wdata_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> !$isunknown(wdata_i))
  else $error("msf_voq_table: unknown write data");
`endif

endmodule
