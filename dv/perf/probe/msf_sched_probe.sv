// Ingress scheduler probe

module msf_sched_probe
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_64,
    localparam int unsigned NV  = CFG.n * CFG.k * NUM_CLS
) (
    input logic                clk_i,
    input logic                rst_ni,
    input tb_t                 tb_i,
    input logic   [PORT_W-1:0] port_idx_i,
    input voq_evt_t            enq_i,
    input link_t               launch_i,
    input logic   [    NV-1:0] credited_i,
    input logic   [    NV-1:0] released_i
);

  import msf_perf_probe_pkg::*;

  // Copy the VOQ states and count the cells entering and leaving the port
  always @(posedge clk_i) begin
    if (rst_ni) begin
      credited[port_idx_i] = '0;
      released[port_idx_i] = '0;
      credited[port_idx_i][NV-1:0] = credited_i;
      released[port_idx_i][NV-1:0] = released_i;
      if (!tb_i.ph && enq_i.vld) accepted[enq_i.voq>>CLS_W]++;
      if (launch_i.vld && launch_i.sop) begin
        if (launch_i.hdr.ra.r.vd) void_seen[port_idx_i] = 1'b1;
        else launched[launch_i.hdr.ra.r.dst]++;
      end
    end
  end

endmodule
