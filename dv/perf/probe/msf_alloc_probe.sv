// Allocator decision probe

module msf_alloc_probe
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG   = CFG_64,
    localparam int unsigned OCC_W = $clog2(CFG.vomq_depth + 1)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            ph_i,
    input cnt_rpt_t                        cnt_i,
    input logic     [CFG.k-1:0][OCC_W-1:0] occ_i,
    input logic     [CFG.k-1:0]            win_i,
    input logic                            vld_i,
    input logic     [      1:0]            recent_vld_i,
    input logic     [      1:0][MOD_W-1:0] recent_om_i,
    input logic     [      1:0][CLS_W-1:0] recent_cls_i,
    input logic     [      1:0]            recent_held_i
);

  // Classify the decision at the end of the first cycle
  always @(posedge clk_i) begin
    if (rst_ni && !ph_i) begin
      logic reported;
      logic ready;
      logic loose;
      int unsigned q;
      reported = 1'b0;
      ready = 1'b0;
      loose = 1'b0;
      q = 0;
      for (int c = 0; c < NUM_CLS; c++) begin
        for (int j = 0; j < CFG.k; j++) begin
          int   cells_used;
          int   flows_used;
          logic pair_ready;
          cells_used = 0;
          flows_used = 0;
          for (int g = 0; g < 2; g++) begin
            if (recent_vld_i[g] && recent_om_i[g] == MOD_W'(j) && recent_cls_i[g] == CLS_W'(c)) begin
              cells_used++;
              if (recent_held_i[g]) flows_used++;
            end
          end
          pair_ready = int'(cnt_i[j][c].cells) > cells_used && int'(cnt_i[j][c].flows) > flows_used;
          reported = reported || cnt_i[j][c].cells != '0;
          ready = ready || pair_ready;
          loose = loose || (pair_ready && occ_i[j] < OCC_W'(CFG.vomq_depth));
        end
      end
      for (int j = 0; j < CFG.k; j++) if (win_i[j]) q = int'(occ_i[j]);
      msf_perf_probe_pkg::port_slots++;
      if (vld_i) begin
        msf_perf_probe_pkg::grants++;
        if (q != 0) msf_perf_probe_pkg::grants_busy++;
        msf_perf_probe_pkg::grant_q_sum += longint'(q);
      end else if (!reported) begin
        msf_perf_probe_pkg::idle_unreported++;
      end else if (!ready) begin
        msf_perf_probe_pkg::idle_in_flight++;
      end else if (loose) begin
        msf_perf_probe_pkg::idle_lone_flow++;
      end else begin
        msf_perf_probe_pkg::idle_vomq_full++;
      end
    end
  end

endmodule
