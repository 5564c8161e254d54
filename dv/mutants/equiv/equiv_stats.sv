// Statistics block at a chosen port count

module equiv_stats
  import msf_pkg::*;
#(
    parameter  int unsigned PORTS = 16,
    localparam cfg_t        CFG   = PORTS == 64 ? CFG_64 : PORTS == 16 ? CFG_16 : CFG_PROOF,
    localparam int unsigned P     = CFG.n * CFG.k,
    localparam int unsigned CP    = CFG.m * CFG.k
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  in_ev_t [    P-1:0] in_ev_i,
    input  eg_ev_t [    P-1:0] eg_ev_i,
    input  cp_ev_t [   CP-1:0] cp_ev_i,
    input  om_ev_t [CFG.k-1:0] om_ev_i,
    input  logic               rd_i,
    input  logic   [     10:0] rd_addr_i,
    output logic               rd_vld_o,
    output logic   [     31:0] rd_data_o
);

  msf_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .in_ev_i  (in_ev_i),
      .eg_ev_i  (eg_ev_i),
      .cp_ev_i  (cp_ev_i),
      .om_ev_i  (om_ev_i),
      .rd_i     (rd_i),
      .rd_addr_i(rd_addr_i),
      .rd_vld_o (rd_vld_o),
      .rd_data_o(rd_data_o)
  );

endmodule
