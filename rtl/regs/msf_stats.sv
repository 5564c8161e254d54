// Statistics counters

module msf_stats
  import msf_pkg::*;
#(
  parameter cfg_t         CFG = CFG_64,
  localparam int unsigned P   = CFG.n * CFG.k,
  localparam int unsigned CP  = CFG.m * CFG.k
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  in_ev_t [P-1:0]      in_ev_i,
  input  eg_ev_t [P-1:0]      eg_ev_i,
  input  cp_ev_t [CP-1:0]     cp_ev_i,
  input  om_ev_t [CFG.k-1:0]  om_ev_i,
  input  logic                rd_i,
  input  logic [10:0]         rd_addr_i,
  output logic                rd_vld_o,
  output logic [31:0]         rd_data_o
);
endmodule
