// Slot allocator

module msf_slot_alloc
  import msf_pkg::*;
#(
  parameter cfg_t        CFG       = CFG_64,
  parameter type         cnt_rpt_t = msf_pkg::cnt_rpt_t,
  parameter type         grant_t   = msf_pkg::grant_t,
  localparam int unsigned P        = CFG.n * CFG.k
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  tb_t                                         tb_i,
  input  logic     [2:0][7:0]                         weight_i,
  input  cnt_rpt_t [P-1:0]                            cnt_i,
  output grant_t   [P-1:0]                            grant_o,
  output logic     [CFG.m-1:0][CFG.k-1:0][CFG.k-1:0][5:0] occ_o,
  output logic     [SLOT_W_MAX-1:0]                   occ_slot_o
);
endmodule
