// VOQ buffer manager

module msf_voq_mgr
  import msf_pkg::*;
#(
  parameter cfg_t        CFG       = CFG_64,
  parameter type         link_t    = msf_pkg::link_t,
  parameter type         voq_evt_t = msf_pkg::voq_evt_t,
  parameter type         deq_rsp_t = msf_pkg::deq_rsp_t,
  parameter type         in_ev_t   = msf_pkg::in_ev_t,
  parameter int unsigned PORT_IDX  = 0
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  tb_t        tb_i,
  input  logic [3:0] thresh_shift_i,
  input  link_t      cell_i,
  output voq_evt_t   enq_o,
  input  voq_evt_t   deq_i,
  output deq_rsp_t   deq_o,
  output in_ev_t     ev_o
);
endmodule
