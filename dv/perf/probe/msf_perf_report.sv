// Periodic probe report

module msf_perf_report #(
    parameter int unsigned PERIOD = 4000
) (
    input logic clk_i,
    input logic rst_ni
);

  longint unsigned cycle = 0;

  // Print the running totals every period
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      if (cycle % PERIOD == 0) begin
        $display(
            "PROBE cycle %0d port_slots %0d grants %0d busy %0d qsum %0d unreported %0d in_flight %0d lone_flow %0d vomq_full %0d thr_drops %0d full_drops %0d backlog_sum %0d samples %0d",
            cycle, msf_perf_probe_pkg::port_slots, msf_perf_probe_pkg::grants,
            msf_perf_probe_pkg::grants_busy, msf_perf_probe_pkg::grant_q_sum,
            msf_perf_probe_pkg::idle_unreported, msf_perf_probe_pkg::idle_in_flight,
            msf_perf_probe_pkg::idle_lone_flow, msf_perf_probe_pkg::idle_vomq_full,
            msf_perf_probe_pkg::threshold_drops, msf_perf_probe_pkg::full_drops,
            msf_perf_probe_pkg::backlog_sum, msf_perf_probe_pkg::backlog_samples);
      end
    end
  end

endmodule
