// Egress port

module msf_egress
  import msf_pkg::*;
#(
  parameter cfg_t        CFG      = CFG_64,
  parameter type         link_t   = msf_pkg::link_t,
  parameter type         eg_ev_t  = msf_pkg::eg_ev_t,
  parameter int unsigned PORT_IDX = 0
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   port_en_i,
  input  link_t                  om_i,
  output logic                   rdy_o,
  output logic                   m_axis_tvalid_o,
  input  logic                   m_axis_tready_i,
  output logic [BEAT_DATA_W-1:0] m_axis_tdata_o,
  output logic [M_TUSER_W-1:0]   m_axis_tuser_o,
  output logic                   m_axis_tlast_o,
  output eg_ev_t                 ev_o
);
endmodule
