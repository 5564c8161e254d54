// Allocator decision probe

module msf_alloc_probe
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG   = CFG_64,
    localparam int unsigned OCC_W = $clog2(CFG.vomq_depth + 1)
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      ph_i,
    input cnt_rpt_t                                  cnt_i,
    input logic     [NUM_CLS-1:0][CFG.k-1:0]         ready_i,
    input logic     [NUM_CLS-1:0][CFG.k-1:0]         feasible_i,
    input logic     [  CFG.k-1:0]                    room_i,
    input logic     [  CFG.k-1:0][OCC_W-1:0]         occ_i,
    input logic     [  CFG.k-1:0]                    win_i,
    input logic     [  CLS_W-1:0]                    cls_i,
    input logic                                      vld_i
);

  import msf_perf_probe_pkg::*;

  int unsigned port;
  logic [NUM_CLS-1:0][CFG.k-1:0] reported_q;

  // Find the port from the instance path, slice g_slice[i] and row g_port[s]
  initial begin
    string path;
    int slice;
    int row;
    slice = -1;
    row = -1;
    path = $sformatf("%m");
    for (int n = 0; n + 8 < path.len(); n++) begin
      if (path.substr(n, n + 7) == "g_slice[") slice = path.substr(n + 8, path.len() - 1).atoi();
      if (path.substr(n, n + 6) == "g_port[") row = path.substr(n + 7, path.len() - 1).atoi();
    end
    if (slice < 0 || row < 0) $fatal(1, "msf_alloc_probe: no slice and row in %s", path);
    port = slice * CFG.n + row;
  end

  // Keep the report that the next decision's pairs come from
  always @(posedge clk_i) begin
    if (rst_ni && ph_i) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        for (int j = 0; j < CFG.k; j++) begin
          reported_q[c][j] <= cnt_i[j][c].cells != '0 && cnt_i[j][c].flows != '0;
        end
      end
    end
  end

  // Classify the decision at the end of the first cycle
  always @(posedge clk_i) begin
    if (rst_ni && !ph_i) begin
      logic reported;
      logic ready;
      logic rule;
      int unsigned q;
      reported = |reported_q;
      ready = |ready_i;
      rule = 1'b0;
      q = 0;
      for (int c = 0; c < NUM_CLS; c++) begin
        for (int j = 0; j < CFG.k; j++) begin
          pair_code_e code;
          if (vld_i && cls_i == CLS_W'(c) && win_i[j]) code = PAIR_GRANTED;
          else if (feasible_i[c][j]) code = cls_i == CLS_W'(c) ? PAIR_RANKING : PAIR_CLASS;
          else if (!reported_q[c][j]) code = PAIR_UNREPORTED;
          else if (!ready_i[c][j]) code = PAIR_INFLIGHT;
          else if (!room_i[j]) code = PAIR_FULL;
          else code = PAIR_RULE;
          pair_code[port][j][c] = code;
          if (code == PAIR_RULE) rule = 1'b1;
        end
      end
      for (int j = 0; j < CFG.k; j++) if (win_i[j]) q = int'(occ_i[j]);
      dec_seen[port] = 1'b1;
      port_slots++;
      if (vld_i) begin
        dec_reason[port] = DEC_GRANT;
        grants++;
        if (q != 0) grants_busy++;
        grant_q_sum += longint'(q);
      end else if (!reported) begin
        dec_reason[port] = DEC_UNREPORTED;
        idle_unreported++;
      end else if (!ready) begin
        dec_reason[port] = DEC_INFLIGHT;
        idle_in_flight++;
      end else if (rule) begin
        dec_reason[port] = DEC_RULE;
        idle_lone_flow++;
      end else begin
        dec_reason[port] = DEC_FULL;
        idle_vomq_full++;
      end
    end
  end

endmodule
