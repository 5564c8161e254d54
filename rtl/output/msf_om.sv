// Output module

module msf_om
  import msf_pkg::*;
#(
  parameter cfg_t        CFG             = CFG_64,
  parameter type         link_t          = msf_pkg::link_t,
  parameter type         om_out_status_t = msf_pkg::om_out_status_t,
  parameter type         om_ev_t         = msf_pkg::om_ev_t,
  parameter int unsigned J_IDX           = 0
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  tb_t                               tb_i,
  input  link_t          [CFG.m-1:0]        in_i,
  output link_t          [CFG.n-1:0]        eg_o,
  input  logic           [CFG.n-1:0]        eg_rdy_i,
  output om_out_status_t [CFG.n-1:0]        status_o,
  output om_ev_t                            ev_o
);
endmodule
