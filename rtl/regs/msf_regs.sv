// APB4 register block

module msf_regs
  import msf_pkg::*;
#(
  parameter cfg_t         CFG = CFG_64,
  localparam int unsigned P   = CFG.n * CFG.k,
  localparam int unsigned CP  = CFG.m * CFG.k
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                psel_i,
  input  logic                penable_i,
  input  logic                pwrite_i,
  input  logic [15:0]         paddr_i,
  input  logic [31:0]         pwdata_i,
  input  logic [3:0]          pstrb_i,
  input  logic [2:0]          pprot_i,
  output logic [31:0]         prdata_o,
  output logic                pready_o,
  output logic                pslverr_o,
  output logic                irq_o,
  output cfg_regs_t           cfg_o,
  output logic                stat_rd_o,
  output logic [10:0]         stat_addr_o,
  input  logic                stat_vld_i,
  input  logic [31:0]         stat_data_i,
  input  in_ev_t [P-1:0]      in_ev_i,
  input  eg_ev_t [P-1:0]      eg_ev_i,
  input  cp_ev_t [CP-1:0]     cp_ev_i,
  input  om_ev_t [CFG.k-1:0]  om_ev_i
);
endmodule
