// Ingress scheduler

module msf_ingress_sched
  import msf_pkg::*;
#(
  parameter cfg_t        CFG       = CFG_64,
  parameter type         link_t    = msf_pkg::link_t,
  parameter type         voq_evt_t = msf_pkg::voq_evt_t,
  parameter type         deq_rsp_t = msf_pkg::deq_rsp_t,
  parameter type         cnt_rpt_t = msf_pkg::cnt_rpt_t,
  parameter type         grant_t   = msf_pkg::grant_t,
  parameter type         req_msg_t = msf_pkg::req_msg_t,
  parameter type         crd_msg_t = msf_pkg::crd_msg_t,
  parameter type         in_ev_t   = msf_pkg::in_ev_t,
  parameter int unsigned PORT_IDX  = 0
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  input  tb_t       tb_i,
  input  cfg_regs_t cfg_i,
  input  voq_evt_t  enq_i,
  output voq_evt_t  deq_o,
  input  deq_rsp_t  deq_i,
  output cnt_rpt_t  cnt_o,
  input  grant_t    grant_i,
  output link_t     launch_o,
  output req_msg_t  req_o,
  input  crd_msg_t  crd_i,
  output in_ev_t    ev_o
);
endmodule
