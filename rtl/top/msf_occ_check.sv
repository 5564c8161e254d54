// VOMQ occupancy cross-check

module msf_occ_check
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_64,
    localparam int unsigned CP  = CFG.m * CFG.k
) (
    input logic                                                  clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input logic                                                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [     CFG.m-1:0][     CFG.k-1:0][CFG.k-1:0][5:0] alloc_occ_i,
    input logic [SLOT_W_MAX-1:0]                                 alloc_occ_slot_i,
    input logic [        CP-1:0][     CFG.k-1:0][      5:0]      cp_occ_i,
    input logic [        CP-1:0][SLOT_W_MAX-1:0]                 cp_occ_slot_i
);

`ifndef SYNTHESIS
  localparam int unsigned K = CFG.k;
  localparam int unsigned LAG = ALLOC_AHEAD + VOMQ_IN_OFS;
  localparam int unsigned HIST = 1 << $clog2(2 * LAG + 2);
  localparam int unsigned HIST_W = $clog2(HIST);
  localparam int unsigned TAG_W = CFG.slot_w;
  localparam int unsigned WARMUP = 4 * HIST;

  typedef logic [CFG.m-1:0][K-1:0][K-1:0][5:0] occ_all_t;

  occ_all_t                hist_occ_q [HIST];
  logic        [TAG_W-1:0] hist_slot_q[HIST];
  logic        [ HIST-1:0] hist_vld_q;
  int unsigned             warm_q;

  // Keep the allocator's counts by logical slot
  // The allocator reports a slot about LAG slots before the banks do, so a
  // ring of HIST entries tagged with the slot covers the gap with margin.
  // Tags are compared on the allocator's slot width, which is narrower in the
  // proof build.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_vld_q <= '0;
      warm_q     <= 0;
    end else begin
      if (warm_q < WARMUP) warm_q <= warm_q + 1;
      hist_vld_q[HIST_W'(alloc_occ_slot_i)]  <= 1'b1;
      hist_slot_q[HIST_W'(alloc_occ_slot_i)] <= TAG_W'(alloc_occ_slot_i);
      hist_occ_q[HIST_W'(alloc_occ_slot_i)]  <= alloc_occ_i;
    end
  end

  // Compare every bank that shows a slot the allocator has reported
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned cp = 0; cp < CP; cp++) begin
        logic [HIST_W-1:0] h;
        h = HIST_W'(cp_occ_slot_i[cp]);
        a_alloc_reported :
        assert (warm_q < WARMUP || (hist_vld_q[h] && hist_slot_q[h] == TAG_W'(cp_occ_slot_i[cp])))
        else $error("msf_occ_check: allocator has no count for slot %0d", cp_occ_slot_i[cp]);
        if (hist_vld_q[h] && hist_slot_q[h] == TAG_W'(cp_occ_slot_i[cp])) begin
          for (int unsigned j = 0; j < K; j++) begin
            a_occ_agree :
            assert (cp_occ_i[cp][j] == hist_occ_q[h][cp/K][cp%K][j])
            else
              $error(
                  "msf_occ_check: slot %0d VOMQ(%0d,%0d,%0d) bank %0d allocator %0d",
                  cp_occ_slot_i[cp],
                  cp / K,
                  cp % K,
                  j,
                  cp_occ_i[cp][j],
                  hist_occ_q[h][cp/K][cp%K][j]
              );
          end
        end
      end
    end
  end

  // Every bank reports the same slot
  for (genvar cp = 1; cp < CP; cp++) begin : g_same_slot
    a_same_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cp_occ_slot_i[cp] == cp_occ_slot_i[0])
    else $error("msf_occ_check: bank %0d reports another slot", cp);
  end
`endif

endmodule
