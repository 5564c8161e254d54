// Scheduler eligibility, pick and count report

module msf_isched_elig
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG       = CFG_64,
    parameter  type         cnt_rpt_t = msf_pkg::cnt_rpt_t,
    parameter  type         grant_t   = msf_pkg::grant_t,
    localparam int unsigned P         = CFG.n * CFG.k,
    localparam int unsigned NV        = P * NUM_CLS,
    localparam int unsigned VI_W      = $clog2(NV),
    localparam int unsigned CRED_W    = $clog2(CFG.ibuf_cells + 1),
    localparam int unsigned D_W       = CFG.n > 1 ? $clog2(CFG.n) : 1,
    localparam int unsigned K_W       = CFG.k > 1 ? $clog2(CFG.k) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  tb_t                   tb_i,
    input  logic                  init_i,
    input  grant_t                grant_i,
    // Pick of the slot, valid in phase 1
    output logic                  pick_vld_o,
    output logic                  pick_found_o,
    output logic     [   K_W-1:0] pick_om_o,
    output logic     [ CLS_W-1:0] pick_cls_o,
    output logic     [  VI_W-1:0] pick_voq_o,
    // Credit changes
    input  logic                  add_i,
    input  logic     [  VI_W-1:0] add_voq_i,
    input  logic     [CRED_W-1:0] add_val_i,
    input  logic                  clr_i,
    input  logic     [  VI_W-1:0] clr_voq_i,
    input  logic                  inc_i,
    input  logic     [  VI_W-1:0] inc_voq_i,
    input  logic                  block_i,
    input  logic     [  VI_W-1:0] block_voq_i,
    // Sweep access
    input  logic     [  VI_W-1:0] rd_voq_i,
    output logic     [CRED_W-1:0] rd_cred_o,
    output logic                  stale_o,
    input  logic                  visit_i,
    output cnt_rpt_t              cnt_o
);

  localparam int unsigned SW = CFG.slot_w;
  localparam int unsigned NG = CFG.k * NUM_CLS;
  localparam logic [SW-1:0] PickOfs = SW'(GRANT_LEAD + 1);
  localparam logic [SW-1:0] RptOfs = SW'(RPT_AHEAD + 1);

  logic     [       NV-1:0][CRED_W-1:0] cred_q;
  logic     [       NV-1:0][    SW-1:0] rel_q;
  logic     [       NV-1:0]             held_pick_q;
  logic     [       NV-1:0]             held_rpt_q;
  logic     [       NV-1:0]             fresh_q;

  logic     [       NV-1:0]             cred_nz;
  logic     [       NV-1:0]             pickable;
  logic     [       NV-1:0][       1:0] min3;
  logic     [       NV-1:0][       1:0] min3_inc;
  logic     [       NV-1:0][       1:0] min3_dec;
  logic     [       NV-1:0][       1:0] min3_next;
  logic     [       NV-1:0]             voq_pick;
  logic     [       NV-1:0]             voq_inc;
  logic     [       NV-1:0]             held_pick_next;
  logic     [       NV-1:0]             held_rpt_next;

  logic     [       NG-1:0][ CFG.n-1:0] grp_req;
  logic     [       NG-1:0][   D_W-1:0] grp_idx;
  logic     [       NG-1:0]             grp_vld;
  logic     [       NG-1:0]             grp_adv;
  logic     [       NG-1:0][ CFG.n-1:0] unused_gnt;

  logic     [K_W+CLS_W-1:0]             sel;
  logic                                 grant_ok;
  logic                                 found;

  logic                                 pick_vld_q;
  logic                                 pick_found_q;
  logic     [      K_W-1:0]             pick_om_q;
  logic     [    CLS_W-1:0]             pick_cls_q;
  logic     [      D_W-1:0]             pick_d_q;
  logic     [       SW-1:0]             pick_rel_q;
  logic                                 pick_hold_pick_q;
  logic                                 pick_hold_rpt_q;
  logic     [     VI_W-1:0]             pick_voq;

  logic                                 port_ph_q;
  logic     [     VI_W-1:0]             port_a_voq;
  logic     [   CRED_W-1:0]             cred_a;
  logic     [   CRED_W-1:0]             cred_b;
  logic                                 rd_hit_inc;
  logic                                 rd_hit_pick;
  logic     [   CRED_W-1:0]             rd_cred_q;
  logic     [   CRED_W-1:0]             add_base;
  logic                                 pick_dec;
  logic     [       SW-1:0]             slot;
  logic     [       SW-1:0]             hold;
  logic     [       SW-1:0]             pick_end_q;
  logic     [       SW-1:0]             rpt_end_q;

  cnt_rpt_t                             cnt_d;
  cnt_rpt_t                             cnt_q;

  function automatic logic [1:0] sat_add(logic [1:0] a, logic [1:0] b);
    logic [2:0] sum;
    sum = 3'(a) + 3'(b);
    return sum[2] ? 2'd3 : sum[1:0];
  endfunction

  assign slot = tb_i.slot[SW-1:0];

  // Derive the per-VOQ eligibility bits
  for (genvar v = 0; v < NV; v++) begin : g_voq
    logic wide;
    assign wide        = |cred_q[v][CRED_W-1:2];
    assign cred_nz[v]  = wide || |cred_q[v][1:0];
    assign min3[v]     = wide ? 2'd3 : cred_q[v][1:0];
    assign min3_inc[v] = (wide || &cred_q[v][1:0]) ? 2'd3 : cred_q[v][1:0] + 2'd1;
    assign min3_dec[v] = wide ? 2'd3 : cred_q[v][1:0] - 2'd1;
    assign pickable[v] = cred_nz[v] && !held_pick_q[v] && !(block_i && block_voq_i == VI_W'(v));
  end

  // Arbitrate within every (OM, class) group
  for (genvar g = 0; g < NG; g++) begin : g_grp
    localparam int unsigned Om = g / NUM_CLS;
    localparam int unsigned Cls = g % NUM_CLS;

    for (genvar d = 0; d < CFG.n; d++) begin : g_req
      assign grp_req[g][d] = pickable[((Om*CFG.n)+d)*NUM_CLS+Cls];
    end

    msf_rr_arb #(
        .N(CFG.n)
    ) u_arb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (grp_req[g]),
        .adv_i (grp_adv[g]),
        .gnt_o (unused_gnt[g]),
        .idx_o (grp_idx[g]),
        .vld_o (grp_vld[g])
    );

    assign grp_adv[g] = found && (sel == (K_W + CLS_W)'(g));
  end

  // Pick for the grant in phase 0
  assign sel      = {grant_i.om[K_W-1:0], grant_i.cls};
  assign grant_ok = !tb_i.ph && !init_i && grant_i.vld;
  assign found    = grant_ok && grp_vld[sel];
  assign hold     = SW'(32'(grant_i.q) * CFG.k);

  // Register the hold of the pick and the slots whose holds end. The slot
  // number is the same in both phases, so phase 1 works from flops only.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_vld_q       <= 1'b0;
      pick_found_q     <= 1'b0;
      pick_om_q        <= '0;
      pick_cls_q       <= '0;
      pick_d_q         <= '0;
      pick_rel_q       <= '0;
      pick_hold_pick_q <= 1'b0;
      pick_hold_rpt_q  <= 1'b0;
      pick_end_q       <= '0;
      rpt_end_q        <= '0;
    end else if (!tb_i.ph) begin
      pick_vld_q       <= grant_ok;
      pick_found_q     <= found;
      pick_om_q        <= grant_i.om[K_W-1:0];
      pick_cls_q       <= grant_i.cls;
      pick_d_q         <= grp_idx[sel];
      pick_rel_q       <= slot + PickOfs + hold;
      pick_hold_pick_q <= (32'(grant_i.q) * CFG.k) > 0;
      pick_hold_rpt_q  <= (32'(grant_i.q) * CFG.k) > (RPT_AHEAD - GRANT_LEAD);
      pick_end_q       <= slot + PickOfs;
      rpt_end_q        <= slot + RptOfs;
    end
  end

  assign pick_voq = VI_W'({pick_om_q, pick_d_q, pick_cls_q});
  assign pick_vld_o = pick_vld_q;
  assign pick_found_o = pick_found_q;
  assign pick_om_o = pick_om_q;
  assign pick_cls_o = pick_cls_q;
  assign pick_voq_o = pick_voq;

  // Select the read port from a local copy of the phase, so the 256-way read
  // does not wait for the buffered phase net. The copy can be wrong only in
  // the first cycle after reset, when every count is still zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_ph_q <= 1'b0;
    end else begin
      port_ph_q <= !tb_i.ph;
    end
  end

  // Read the added VOQ in phase 0, the swept VOQ in phase 1 and the picked
  // VOQ in both
  assign port_a_voq = port_ph_q ? rd_voq_i : add_voq_i;
  assign cred_a = cred_q[port_a_voq];
  assign cred_b = cred_q[pick_voq];
  assign pick_dec = pick_found_q && !(inc_i && inc_voq_i == pick_voq);
  assign add_base = (clr_i && add_voq_i == clr_voq_i) ? '0 : cred_a;
  assign stale_o    = cred_nz[rd_voq_i] && !fresh_q[rd_voq_i]
                      && !(pick_found_q && pick_voq == rd_voq_i);

  // Capture the swept count as it will be in phase 0, when the sweep uses it
  // with the same address. Registering it keeps the 256-way read off the
  // path into the counter tables.
  assign rd_hit_inc = inc_i && (inc_voq_i == rd_voq_i);
  assign rd_hit_pick = pick_found_q && (pick_voq == rd_voq_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_cred_q <= '0;
    end else if (tb_i.ph) begin
      unique case ({
        rd_hit_inc, rd_hit_pick
      })
        2'b10:   rd_cred_q <= cred_a + 1'b1;
        2'b01:   rd_cred_q <= cred_a - 1'b1;
        default: rd_cred_q <= cred_a;
      endcase
    end
  end

  assign rd_cred_o = rd_cred_q;

  // Evaluate holds and counts for the next slot. Each VOQ steps its own
  // count, which keeps the shared read ports out of the report path. A pick
  // and an increment of one VOQ in the same slot cancel.
  for (genvar v = 0; v < NV; v++) begin : g_next
    logic is_pick;
    logic is_inc;
    assign is_pick = pick_found_q && (pick_voq == VI_W'(v));
    assign is_inc = inc_i && (inc_voq_i == VI_W'(v));
    assign voq_pick[v] = is_pick && !is_inc;
    assign voq_inc[v] = is_inc && !is_pick;
    assign min3_next[v] = voq_pick[v] ? min3_dec[v] : (voq_inc[v] ? min3_inc[v] : min3[v]);
    assign held_pick_next[v] = is_pick ? pick_hold_pick_q
                               : held_pick_q[v] && (rel_q[v] != pick_end_q);
    assign held_rpt_next[v] = is_pick ? pick_hold_rpt_q : held_rpt_q[v] && (rel_q[v] != rpt_end_q);
  end

  // Sum each group in a tree of saturating adds, which gives the same result
  // as a full sum saturated at the end
  always_comb begin
    cnt_d = '0;
    for (int unsigned g = 0; g < NG; g++) begin
      logic [CFG.n-1:0][1:0] cells;
      logic [CFG.n-1:0][1:0] flows;
      for (int unsigned d = 0; d < CFG.n; d++) begin
        int unsigned v;
        v = (((g / NUM_CLS) * CFG.n) + d) * NUM_CLS + (g % NUM_CLS);
        cells[d] = held_rpt_next[v] ? 2'd0 : min3_next[v];
        flows[d] = {1'b0, !held_rpt_next[v] && min3_next[v] != 2'd0};
      end
      for (int unsigned width = CFG.n >> 1; width >= 1; width = width >> 1) begin
        for (int unsigned d = 0; d < width; d++) begin
          cells[d] = sat_add(cells[2*d], cells[2*d+1]);
          flows[d] = sat_add(flows[2*d], flows[2*d+1]);
        end
      end
      cnt_d[g/NUM_CLS][g%NUM_CLS].cells = cells[0];
      cnt_d[g/NUM_CLS][g%NUM_CLS].flows = flows[0];
    end
  end

  // Update credits, holds and the report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cred_q      <= '0;
      rel_q       <= '0;
      held_pick_q <= '0;
      held_rpt_q  <= '0;
      fresh_q     <= '0;
      cnt_q       <= '0;
    end else if (!tb_i.ph) begin
      if (clr_i && !(add_i && add_voq_i == clr_voq_i)) begin
        cred_q[clr_voq_i] <= '0;
      end
      if (add_i) begin
        cred_q[add_voq_i] <= add_base + add_val_i;
      end

      // Restart the hold age of a VOQ whose first credit arrives, so the
      // sweep never counts time spent without a credit
      if (add_i && add_base == '0) begin
        fresh_q[add_voq_i] <= 1'b1;
      end
    end else begin
      for (int unsigned v = 0; v < NV; v++) begin
        if (voq_inc[v]) begin
          cred_q[v] <= cred_q[v] + 1'b1;
        end
      end
      if (pick_dec) begin
        cred_q[pick_voq] <= cred_b - 1'b1;
      end
      if (pick_found_q) begin
        rel_q[pick_voq] <= pick_rel_q;
      end
      held_pick_q <= held_pick_next;
      held_rpt_q  <= held_rpt_next;
      if (visit_i) begin
        fresh_q[rd_voq_i] <= 1'b0;
      end
      if (pick_found_q) begin
        fresh_q[pick_voq] <= 1'b1;
      end
      for (int unsigned v = 0; v < NV; v++) begin
        if (voq_inc[v] && !cred_nz[v]) begin
          fresh_q[v] <= 1'b1;
        end
      end
      cnt_q <= init_i ? '0 : cnt_d;
    end
  end

  assign cnt_o = cnt_q;

`ifndef SYNTHESIS
  a_add_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (add_i || clr_i || block_i) |-> !tb_i.ph)
  else $error("msf_isched_elig: credit add or clear outside phase 0");

  a_inc_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inc_i |-> tb_i.ph)
  else $error("msf_isched_elig: credit increment outside phase 1");

  a_add_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   add_i |-> 32'(cred_a) + 32'(add_val_i) <= CFG.ibuf_cells)
  else $error("msf_isched_elig: credited count beyond the buffer");

  a_inc_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   inc_i |-> 32'(cred_q[inc_voq_i]) < CFG.ibuf_cells)
  else $error("msf_isched_elig: credited count beyond the buffer");

  a_sweep_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tb_i.ph |=> rd_voq_i == $past(rd_voq_i))
  else $error("msf_isched_elig: sweep address changed between phase 1 and phase 0");

  a_port_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> port_ph_q == tb_i.ph)
  else $error("msf_isched_elig: phase did not alternate");

  a_pick_credited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tb_i.ph && pick_found_q |-> cred_b != '0)
  else $error("msf_isched_elig: picked VOQ holds no credited cell");

  a_clear_not_picked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clr_i |-> !(found && grp_idx[sel] == clr_voq_i[D_W+CLS_W-1:CLS_W]
                               && sel == {clr_voq_i[VI_W-1:D_W+CLS_W], clr_voq_i[CLS_W-1:0]}))
  else $error("msf_isched_elig: credit hold return on the VOQ being picked");
`endif

endmodule
