// Credit scheduler of one output module

module msf_credit_sched
  import msf_pkg::*;
#(
  parameter cfg_t        CFG             = CFG_64,
  parameter type         req_msg_t       = msf_pkg::req_msg_t,
  parameter type         crd_msg_t       = msf_pkg::crd_msg_t,
  parameter type         om_out_status_t = msf_pkg::om_out_status_t,
  parameter int unsigned J_IDX           = 0
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  tb_t                               tb_i,
  input  cfg_regs_t                         cfg_i,
  input  req_msg_t       [CFG.n-1:0]        req_i,
  output crd_msg_t       [CFG.n-1:0]        crd_o,
  input  om_out_status_t [CFG.n-1:0]        status_i,
  output logic           [3:0]              plane_err_o
);
endmodule
