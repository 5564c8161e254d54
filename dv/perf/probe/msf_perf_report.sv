// Output attribution and periodic probe report

module msf_perf_report
  import msf_pkg::*;
#(
    parameter cfg_t        CFG    = CFG_64,
    parameter int unsigned PERIOD = 4000
) (
    input logic clk_i,
    input logic rst_ni,
    input tb_t  tb_i
);

  import msf_perf_probe_pkg::*;

  localparam int unsigned P = CFG.n * CFG.k;

  longint unsigned cycle = 0;

  // Classify every output and port once a slot, after the probes of the
  // second cycle have copied their state
  always @(negedge clk_i) begin
    if (rst_ni && tb_i.ph) begin
      for (int v = 0; v < P; v++) begin
        out_slots++;
        if (!sent_seen[v] && accepted[v] > sent[v]) begin
          bit present[7];
          int first;
          pair_code_e best;
          best = PAIR_CODES;
          present = '{default: 1'b0};
          for (int u = 0; u < P; u++) begin
            for (int c = 0; c < NUM_CLS; c++) begin
              if (!credited[u][v*NUM_CLS+c]) continue;
              if (!released[u][v*NUM_CLS+c]) begin
                present[1] = 1'b1;
              end else begin
                present[2] = 1'b1;
                if (pair_code[u][v/CFG.n][c] < best) best = pair_code[u][v/CFG.n][c];
              end
            end
          end
          present[0] = outstanding[v] >= credit_cap && accepted[v] > launched[v];
          present[3] = launched[v] > arrived[v];
          present[4] = accepted[v] > launched[v] && outstanding[v] < credit_cap;
          present[5] = arrived[v] > sent[v];
          present[6] = !(present[0] || present[1] || present[2] || present[3] || present[4] ||
                         present[5]);
          first = -1;
          for (int x = 0; x < 7; x++) begin
            if (!present[x]) continue;
            out_present[x]++;
            if (first < 0) first = x;
          end
          out_waiting++;
          for (int u = 0; u < P; u++) begin
            if (credited[u][v*NUM_CLS+:NUM_CLS] == '0) continue;
            credited_ports_waiting++;
            if (first == 0) credited_ports_cap++;
          end
          out_first[first]++;
          if (present[0] && requests_pending[v]) out_cap_pending++;
          if (first == 2) ungranted[best]++;
        end
        sent_seen[v] = 1'b0;
      end
      for (int u = 0; u < P; u++) begin
        if (dec_seen[u] && credited[u] != '0) begin
          port_credited++;
          if (dec_reason[u] != DEC_GRANT) begin
            if ((credited[u] & released[u]) == '0) port_reason[0]++;
            else port_reason[int'(dec_reason[u])]++;
          end
        end
        if (void_seen[u] && credited[u] != '0) port_reason[5]++;
        dec_seen[u]  = 1'b0;
        void_seen[u] = 1'b0;
      end
    end
  end

  // Print the running totals every period
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      if (cycle % PERIOD == 0) begin
        $display(
            "PROBE cycle %0d port_slots %0d grants %0d busy %0d qsum %0d unreported %0d in_flight %0d lone_flow %0d vomq_full %0d thr_drops %0d full_drops %0d backlog_sum %0d samples %0d",
            cycle, port_slots, grants, grants_busy, grant_q_sum, idle_unreported, idle_in_flight,
            idle_lone_flow, idle_vomq_full, threshold_drops, full_drops, backlog_sum,
            backlog_samples);
        $display(
            "PROBE cycle %0d out_slots %0d out_waiting %0d first_cap %0d first_held %0d first_ungranted %0d first_central %0d first_loop %0d first_om %0d first_other %0d",
            cycle, out_slots, out_waiting, out_first[0], out_first[1], out_first[2], out_first[3],
            out_first[4], out_first[5], out_first[6]);
        $display(
            "PROBE cycle %0d present_cap %0d present_held %0d present_ungranted %0d present_central %0d present_loop %0d present_om %0d present_other %0d cap_pending %0d",
            cycle, out_present[0], out_present[1], out_present[2], out_present[3], out_present[4],
            out_present[5], out_present[6], out_cap_pending);
        $display(
            "PROBE cycle %0d un_granted %0d un_ranking %0d un_class %0d un_rule %0d un_full %0d un_inflight %0d un_unreported %0d",
            cycle, ungranted[0], ungranted[1], ungranted[2], ungranted[3], ungranted[4],
            ungranted[5], ungranted[6]);
        $display(
            "PROBE cycle %0d port_credited %0d port_held %0d port_unreported %0d port_inflight %0d port_rule %0d port_full %0d port_void %0d",
            cycle, port_credited, port_reason[0], port_reason[1], port_reason[2], port_reason[3],
            port_reason[4], port_reason[5]);
        $display(
            "PROBE cycle %0d share_slots %0d share_holders_all %0d share_max_all %0d share_cap_slots %0d share_holders_cap %0d share_counted_cap %0d share_max_cap %0d share_over_cap %0d share_parked_cap %0d",
            cycle, share_slots, share_holders_all, share_max_all, share_cap_slots,
            share_holders_cap, share_counted_cap, share_max_cap, share_over_cap, share_parked_cap);
        $display(
            "PROBE cycle %0d share_grants %0d share_grants_over %0d share_grants_fair %0d share_grants_debt %0d share_grants_stale %0d credited_ports_cap %0d credited_ports_waiting %0d",
            cycle, share_grants, share_grants_over, share_grants_fair, share_grants_debt,
            share_grants_stale, credited_ports_cap, credited_ports_waiting);
        $display(
            "PROBE cycle %0d outstanding_sum %0d egress_level_sum %0d candidate_slots %0d candidate_granted %0d candidate_cap %0d candidate_token %0d candidate_other %0d",
            cycle, outstanding_sum, egress_level_sum, candidate_slots, candidate_granted,
            candidate_cap, candidate_token, candidate_other);
      end
    end
  end

endmodule
