// Ingress cell receiver

module msf_ingress_rx
  import msf_pkg::*;
#(
  parameter cfg_t        CFG      = CFG_64,
  parameter type         link_t   = msf_pkg::link_t,
  parameter type         in_ev_t  = msf_pkg::in_ev_t,
  parameter int unsigned PORT_IDX = 0
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   port_en_i,
  input  logic [MAX_PORTS-1:0]   out_en_i,
  input  logic                   s_axis_tvalid_i,
  output logic                   s_axis_tready_o,
  input  logic [BEAT_DATA_W-1:0] s_axis_tdata_i,
  input  logic [S_TUSER_W-1:0]   s_axis_tuser_i,
  input  logic                   s_axis_tlast_i,
  output link_t                  cell_o,
  output in_ev_t                 ev_o
);
endmodule
