// Ingress buffer probe

module msf_ingress_probe #(
    parameter int unsigned CELLS = 1024,
    parameter int unsigned CNT_W = 11
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             ph_i,
    input logic             thr_drop_i,
    input logic             full_drop_i,
    input logic [CNT_W-1:0] free_cnt_i
);

  // Count drops and sample the backlog once a slot
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (thr_drop_i) msf_perf_probe_pkg::threshold_drops++;
      if (full_drop_i) msf_perf_probe_pkg::full_drops++;
      if (ph_i) begin
        msf_perf_probe_pkg::backlog_sum += longint'(CELLS) - longint'(free_cnt_i);
        msf_perf_probe_pkg::backlog_samples++;
      end
    end
  end

endmodule
