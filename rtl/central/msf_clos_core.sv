// Clos core: slot counter, crossbars and plane lanes

module msf_clos_core
  import msf_pkg::*;
#(
  parameter cfg_t        CFG       = CFG_64,
  parameter type         link_t    = msf_pkg::link_t,
  parameter type         req_msg_t = msf_pkg::req_msg_t,
  parameter type         crd_msg_t = msf_pkg::crd_msg_t,
  localparam int unsigned P        = CFG.n * CFG.k,
  localparam int unsigned CP       = CFG.m * CFG.k
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  output tb_t                           tb_o,
  input  link_t    [P-1:0]              launch_i,
  output link_t    [CP-1:0]             cp_in_o,
  input  link_t    [CP-1:0]             cp_out_i,
  output link_t    [CFG.k-1:0][CFG.m-1:0] om_in_o,
  input  req_msg_t [P-1:0]              req_i,
  output req_msg_t [CFG.k-1:0][CFG.n-1:0] om_req_o,
  input  crd_msg_t [CFG.k-1:0][CFG.n-1:0] om_crd_i,
  output crd_msg_t [P-1:0]              crd_o
);
endmodule
