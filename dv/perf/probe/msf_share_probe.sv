// Source share probe

module msf_share_probe
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG   = CFG_64,
    parameter  int unsigned OUT_W = 9,
    localparam int unsigned P     = CFG.n * CFG.k,
    localparam int unsigned SRC_W = $clog2(P)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            ph_i,
    input logic [        7:0]              cap_i,
    input logic [SHARE_W-1:0]              share_i,
    input logic [      P-1:0][SHARE_W-1:0] count_i,
    input logic [      P-1:0]              under_i,
    input logic [      P-1:0]              hold_i,
    input logic [  OUT_W-1:0]              outstanding_i,
    input logic                            grant_i,
    input logic [  SRC_W-1:0]              grant_src_i,
    input logic [  CLS_W-1:0]              grant_cls_i,
    input logic [NUM_CLS-1:0]              fair_i,
    input logic                            debt_i,
    input logic [        1:0]              token_i,
    input logic                            pick_any_i,
    input logic                            room_i,
    input int unsigned                     level_i
);

  import msf_perf_probe_pkg::*;

  // Sum the share counts of the output once a slot, in phase 1
  always @(posedge clk_i) begin
    if (rst_ni && ph_i) begin
      int unsigned holders;
      int unsigned counted;
      int unsigned most;
      int unsigned over;
      int unsigned parked;
      holders = 0;
      counted = 0;
      most = 0;
      over = 0;
      parked = 0;
      for (int s = 0; s < P; s++) begin
        if (count_i[s] != '0) holders++;
        counted += int'(count_i[s]);
        if (int'(count_i[s]) > most) most = int'(count_i[s]);
        if (share_i != '0 && count_i[s] >= share_i) over++;
        if (hold_i[s]) parked++;
      end
      share_slots++;
      outstanding_sum += int'(outstanding_i);
      egress_level_sum += level_i;
      if (pick_any_i) begin
        candidate_slots++;
        if (room_i) candidate_granted++;
        else if (int'(outstanding_i) >= int'(cap_i)) candidate_cap++;
        else if (token_i == '0) candidate_token++;
        else candidate_other++;
      end
      share_holders_all += holders;
      share_max_all += most;
      if (int'(outstanding_i) >= int'(cap_i)) begin
        share_cap_slots++;
        share_holders_cap += holders;
        share_counted_cap += counted;
        share_max_cap += most;
        share_over_cap += over;
        share_parked_cap += parked;
      end

      // Classify the grant by the flags it was chosen under
      if (grant_i) begin
        share_grants++;
        if (!under_i[grant_src_i]) begin
          share_grants_over++;
          if (fair_i[grant_cls_i]) share_grants_fair++;
          else if (debt_i) share_grants_debt++;
        end else if (share_i != '0 && count_i[grant_src_i] >= share_i) begin
          share_grants_stale++;
        end
      end
    end
  end

endmodule
