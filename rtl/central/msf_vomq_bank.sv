// VOMQ bank of one central point

module msf_vomq_bank
  import msf_pkg::*;
#(
  parameter cfg_t        CFG     = CFG_64,
  parameter type         link_t  = msf_pkg::link_t,
  parameter type         cp_ev_t = msf_pkg::cp_ev_t,
  parameter int unsigned P_IDX   = 0
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  tb_t                        tb_i,
  input  link_t                      in_i,
  output link_t                      out_o,
  output logic [CFG.k-1:0][5:0]      occ_o,
  output logic [SLOT_W_MAX-1:0]      occ_slot_o,
  output cp_ev_t                     ev_o
);
endmodule
