// Output module, egress and credit scheduler probes

module msf_om_probe
  import msf_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic              clk_i,
    input logic              rst_ni,
    input link_t [LANES-1:0] in_i
);

  // Count the cells written into the shared buffer per output
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (in_i[lane].vld && in_i[lane].sop && !in_i[lane].hdr.ra.r.vd) begin
          msf_perf_probe_pkg::arrived[in_i[lane].hdr.ra.r.dst]++;
        end
      end
    end
  end

endmodule

module msf_egress_probe
  import msf_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [PORT_W-1:0] port_idx_i,
    input logic              tvalid_i,
    input logic              tready_i,
    input logic              tlast_i
);

  // Count the cells sent on the output
  always @(posedge clk_i) begin
    if (rst_ni && tvalid_i && tready_i && tlast_i) begin
      msf_perf_probe_pkg::sent[port_idx_i]++;
      msf_perf_probe_pkg::sent_seen[port_idx_i] = 1'b1;
    end
  end

endmodule

module msf_credit_probe
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG     = CFG_64,
    parameter  int unsigned OUT_W   = 9,
    parameter  int unsigned BUDGET_W = 4,
    localparam int unsigned P       = CFG.n * CFG.k
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic [MOD_W-1:0]                                       om_idx_i,
    input logic [      7:0]                                       cap_i,
    input logic [CFG.n-1:0][   OUT_W-1:0]                         outstanding_i,
    input logic [CFG.n-1:0][ NUM_CLS-1:0][P-1:0][BUDGET_W-1:0]    budget_i
);

  // Copy the outstanding count and whether requests wait, per output
  always @(posedge clk_i) begin
    if (rst_ni) begin
      msf_perf_probe_pkg::credit_cap = int'(cap_i);
      for (int d = 0; d < CFG.n; d++) begin
        int unsigned out;
        out = int'(om_idx_i) * CFG.n + d;
        msf_perf_probe_pkg::outstanding[out] = int'(outstanding_i[d]);
        msf_perf_probe_pkg::requests_pending[out] = |budget_i[d];
      end
    end
  end

endmodule
