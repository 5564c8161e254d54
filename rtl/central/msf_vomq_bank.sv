// VOMQ bank of one central point

module msf_vomq_bank
  import msf_pkg::*;
#(
    parameter cfg_t CFG     = CFG_64,
    parameter type  link_t  = msf_pkg::link_t,
    parameter type  cp_ev_t = msf_pkg::cp_ev_t
) (
    input  logic                         clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic   [     MOD_W-1:0]      com_in_idx_i,
    input  tb_t                          tb_i,
    input  link_t                        in_i,
    output link_t                        out_o,
    output logic   [     CFG.k-1:0][5:0] occ_o,
    output logic   [SLOT_W_MAX-1:0]      occ_slot_o,
    output cp_ev_t                       ev_o
);

  localparam int unsigned K = CFG.k;
  localparam int unsigned DEPTH = CFG.vomq_depth;
  localparam int unsigned J_W = K > 1 ? $clog2(K) : 1;
  localparam int unsigned N_W = CFG.n > 1 ? $clog2(CFG.n) : 0;
  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RAM_DEPTH = K * DEPTH;
  localparam int unsigned ADDR_W = $clog2(RAM_DEPTH);

  typedef logic [J_W-1:0] vomq_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;

  typedef struct packed {
    hdr_t  hdr;
    beat_t beat0;
    beat_t beat1;
  } cell_word_t;

  localparam int unsigned CELL_W = $bits(cell_word_t);

  localparam logic [SLOT_W_MAX-1:0] OCC_SLOT_RESET = SLOT_W_MAX'(0 - VOMQ_IN_OFS - 1);

  // Destination OM of a port number
  function automatic vomq_t om_of(input logic [PORT_W-1:0] port);
    return vomq_t'(port >> N_W);
  endfunction

  // OM that COM input idx reaches in logical slot s
  // Only the low J_W bits of the slot matter, because k is a power of two
  // and divides the schedule period.
  function automatic vomq_t served_om(input vomq_t idx, input vomq_t s);
    return idx - s;
  endfunction

  logic [SLOT_W_MAX-1:0] slot_next;
  logic [SLOT_W_MAX-1:0] logic_slot;

  ptr_t [K-1:0] head_q;
  ptr_t [K-1:0] tail_q;
  cnt_t [K-1:0] count_q;
  vomq_t svc_j_q;
  logic [SLOT_W_MAX-1:0] occ_slot_q;

  logic svc_req;
  logic rd_vld_q;
  vomq_t rd_j_q;

  route_t enq_route;
  meta_t enq_meta;
  logic enq_route_ok;
  logic enq_meta_ok;
  logic enq_corr;
  route_t enq_route_fix;
  hdr_t enq_hdr_fix;
  route_t enq_raw_a;
  logic enq_arrive;
  logic enq_repaired;

  logic arr_vld_q;
  vomq_t arr_j_q;
  hdr_t arr_hdr_q;
  beat_t arr_beat0_q;
  logic arr_room;
  logic [K-1:0] leave;
  logic [K-1:0] enter;
  logic arr_write;

  logic ram_en;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  cell_word_t ram_wdata;
  cell_word_t ram_rdata;

  route_t deq_route;
  meta_t deq_meta;
  logic deq_route_ok;
  logic deq_meta_ok;
  logic deq_corr;
  beat_t deq_beat0;
  beat_t deq_beat1;
  logic [1:0] deq_data_corr;
  logic [1:0] deq_data_uncorr;

  logic s1_vld_q;
  vomq_t s1_j_q;
  route_cw_t s1_raw_a_q;
  route_cw_t s1_raw_b_q;
  route_t s1_route_q;
  meta_t s1_meta_q;
  logic s1_route_ok_q;
  logic s1_meta_ok_q;
  logic s1_hdr_corr_q;
  beat_t s1_beat0_q;
  beat_t s1_beat1_q;
  logic s1_data_corr_q;
  logic s1_data_uncorr_q;

  route_t out_route;
  meta_t out_meta;
  hdr_t out_hdr;
  logic out_no_data;
  logic out_hdr_drop;
  logic out_route_bad;
  logic out_repaired;

  link_t out_q;
  cp_ev_t enq_ev;
  cp_ev_t deq_ev;
  cp_ev_t ev_q;

  // Logical slot of this real slot, and its service one slot ahead
  assign slot_next  = tb_i.slot + 1'b1;
  assign logic_slot = tb_i.slot - SLOT_W_MAX'(VOMQ_IN_OFS);

  // Reset the served VOMQ to zero, because the index is an input here.
  // Every count is zero until the first phase 1 loads the real value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      svc_j_q    <= '0;
      occ_slot_q <= OCC_SLOT_RESET;
    end else if (tb_i.ph) begin
      svc_j_q    <= served_om(vomq_t'(com_in_idx_i), vomq_t'(slot_next - SLOT_W_MAX'(VOMQ_IN_OFS)));
      occ_slot_q <= logic_slot;
    end
  end

  // Check the arriving header
  msf_hdr_dec u_enq_dec (
      .hdr_i     (in_i.hdr),
      .route_o   (enq_route),
      .meta_o    (enq_meta),
      .route_ok_o(enq_route_ok),
      .meta_ok_o (enq_meta_ok),
      .corr_o    (enq_corr)
  );

  // Turn a cell with a bad header into a dropped cell
  // With no routing copy left, copy A's raw fields pick the VOMQ. The cell is
  // kept there so that the bank never loses an entry the allocator counted.
  assign enq_raw_a = in_i.hdr.ra.r;

  always_comb begin
    enq_route_fix = enq_route;
    if (!enq_route_ok) begin
      enq_route_fix     = enq_raw_a;
      enq_route_fix.vd  = 1'b0;
      enq_route_fix.drp = 1'b1;
    end else if (!enq_meta_ok) begin
      enq_route_fix.drp = 1'b1;
    end
  end

  msf_hdr_enc u_enq_enc (
      .route_i(enq_route_fix),
      .meta_i (enq_meta),
      .hdr_o  (enq_hdr_fix)
  );

  assign enq_arrive   = !tb_i.ph && in_i.vld && in_i.sop;
  // Count a header as repaired when a single error was corrected or one
  // routing copy was rebuilt from the other
  assign enq_repaired = enq_corr || (enq_route_ok && in_i.hdr.ra != in_i.hdr.rb);

  always_comb begin
    enq_ev            = '0;
    enq_ev.ecc_corr   = enq_arrive && enq_repaired;
    enq_ev.hdr_drop   = enq_arrive && !(enq_route_ok && enq_meta_ok);
    enq_ev.ecc_uncorr = enq_arrive && !enq_route_ok;
  end

  // Register the first beat and the fixed header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_vld_q <= 1'b0;
      arr_j_q   <= '0;
    end else if (!tb_i.ph) begin
      arr_vld_q <= enq_arrive;
      arr_j_q   <= om_of(enq_route_fix.dst);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tb_i.ph) begin
      arr_hdr_q   <= enq_hdr_fix;
      arr_beat0_q <= in_i.beat;
    end
  end

  // Serve the scheduled VOMQ in phase 0
  assign svc_req = !tb_i.ph && count_q[svc_j_q] != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_vld_q <= 1'b0;
      rd_j_q   <= '0;
    end else if (!tb_i.ph) begin
      rd_vld_q <= svc_req;
      rd_j_q   <= svc_j_q;
    end
  end

  // Write the arrival in phase 1
  // The service of this slot is already counted, so a VOMQ that is full at
  // the start of the slot takes a cell in its own service slot.
  assign arr_room = 32'(count_q[arr_j_q]) - 32'(rd_vld_q && rd_j_q == arr_j_q) < DEPTH;
  assign arr_write = tb_i.ph && arr_vld_q && arr_room;

  assign ram_wdata.hdr = arr_hdr_q;
  assign ram_wdata.beat0 = arr_beat0_q;
  assign ram_wdata.beat1 = in_i.beat;

  assign ram_en = svc_req || arr_write;
  assign ram_we = arr_write;
  assign ram_addr = arr_write ? {arr_j_q, tail_q[arr_j_q]} : {svc_j_q, head_q[svc_j_q]};

  msf_ram_sp #(
      .WIDTH     (CELL_W),
      .DEPTH     (RAM_DEPTH),
      .WDATA_FALL(1'b1)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Update pointers and counts at the end of the slot
  always_comb begin
    for (int unsigned j = 0; j < K; j++) begin
      leave[j] = rd_vld_q && rd_j_q == vomq_t'(j);
      enter[j] = arr_write && arr_j_q == vomq_t'(j);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (tb_i.ph) begin
      for (int unsigned j = 0; j < K; j++) begin
        if (leave[j]) head_q[j] <= head_q[j] + 1'b1;
        if (enter[j]) tail_q[j] <= tail_q[j] + 1'b1;
        count_q[j] <= count_q[j] + cnt_t'(enter[j]) - cnt_t'(leave[j]);
      end
    end
  end

  assign occ_slot_o = occ_slot_q;

  always_comb begin
    occ_o = '0;
    for (int unsigned j = 0; j < K; j++) begin
      occ_o[j] = 6'(count_q[j]);
    end
  end

  // Check the dequeued header and data
  // The read data holds until the next read, so it is taken in phase 0 of
  // the following slot.
  msf_hdr_dec u_deq_dec (
      .hdr_i     (ram_rdata.hdr),
      .route_o   (deq_route),
      .meta_o    (deq_meta),
      .route_ok_o(deq_route_ok),
      .meta_ok_o (deq_meta_ok),
      .corr_o    (deq_corr)
  );

  // Only the re-encoded beats move on
  // verilator lint_off PINCONNECTEMPTY
  msf_beat_dec u_deq_beat0 (
      .beat_i  (ram_rdata.beat0),
      .data_o  (),
      .beat_o  (deq_beat0),
      .corr_o  (deq_data_corr[0]),
      .uncorr_o(deq_data_uncorr[0])
  );

  msf_beat_dec u_deq_beat1 (
      .beat_i  (ram_rdata.beat1),
      .data_o  (),
      .beat_o  (deq_beat1),
      .corr_o  (deq_data_corr[1]),
      .uncorr_o(deq_data_uncorr[1])
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_vld_q <= 1'b0;
      s1_j_q   <= '0;
    end else if (!tb_i.ph) begin
      s1_vld_q <= rd_vld_q;
      s1_j_q   <= rd_j_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tb_i.ph) begin
      s1_raw_a_q       <= ram_rdata.hdr.ra;
      s1_raw_b_q       <= ram_rdata.hdr.rb;
      s1_route_q       <= deq_route;
      s1_meta_q        <= deq_meta;
      s1_route_ok_q    <= deq_route_ok;
      s1_meta_ok_q     <= deq_meta_ok;
      s1_hdr_corr_q    <= deq_corr;
      s1_beat0_q       <= deq_beat0;
      s1_beat1_q       <= deq_beat1;
      s1_data_corr_q   <= |deq_data_corr;
      s1_data_uncorr_q <= |deq_data_uncorr;
    end
  end

  // Fix the header for the way out
  // A routing field that disagrees with the VOMQ, or no routing copy at all,
  // makes a dropped cell addressed to the served OM.
  always_comb begin
    out_route     = s1_route_q;
    out_meta      = s1_meta_q;
    out_route_bad = !s1_route_ok_q || om_of(s1_route_q.dst) != s1_j_q;
    if (!s1_route_ok_q) begin
      out_route     = s1_raw_a_q.r;
      out_route.vd  = 1'b0;
      out_route.dst = PORT_W'({s1_j_q, s1_raw_a_q.r.dst[N_W-1:0]});
    end
    out_hdr_drop = out_route_bad || !s1_meta_ok_q;
    if (out_hdr_drop) out_route.drp = 1'b1;
    out_no_data = out_route.vd || out_route.drp;
    if (!out_no_data && s1_data_uncorr_q) out_meta.err = 1'b1;
  end

  msf_hdr_enc u_deq_enc (
      .route_i(out_route),
      .meta_i (out_meta),
      .hdr_o  (out_hdr)
  );

  assign out_repaired = s1_hdr_corr_q || (s1_route_ok_q && s1_raw_a_q != s1_raw_b_q);

  always_comb begin
    deq_ev            = '0;
    deq_ev.ecc_corr   = s1_vld_q && (out_repaired || (!out_no_data && s1_data_corr_q));
    deq_ev.hdr_drop   = s1_vld_q && out_hdr_drop;
    deq_ev.ecc_uncorr = s1_vld_q && (!s1_route_ok_q || (!out_no_data && s1_data_uncorr_q));
  end

  // Send the first beat in phase 0 and the second in phase 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (tb_i.ph) begin
      out_q.vld  <= s1_vld_q;
      out_q.sop  <= s1_vld_q;
      out_q.hdr  <= out_hdr;
      out_q.beat <= s1_beat0_q;
    end else begin
      out_q.sop  <= 1'b0;
      out_q.beat <= s1_beat1_q;
    end
  end

  assign out_o = out_q;

  // Pulse enqueue events in phase 1 and dequeue events in phase 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q <= tb_i.ph ? deq_ev : enq_ev;
    end
  end

  assign ev_o = ev_q;

`ifndef SYNTHESIS
  initial begin
    if ((DEPTH & (DEPTH - 1)) != 0 || (K & (K - 1)) != 0) begin
      $fatal(1, "msf_vomq_bank: VOMQ depth and k must be powers of two");
    end
    if (CNT_W > 6) $fatal(1, "msf_vomq_bank: VOMQ depth does not fit the occupancy port");
  end

  // Check that the index is a constant in range
  a_idx_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(com_in_idx_i) < K)
  else $error("msf_vomq_bank: COM input index %0d out of range", com_in_idx_i);

  a_idx_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(com_in_idx_i))
  else $error("msf_vomq_bank %0d: COM input index changed", com_in_idx_i);

  // Arrival never finds its VOMQ full
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tb_i.ph && arr_vld_q |-> arr_room)
  else $error("msf_vomq_bank %0d: arrival into full VOMQ %0d", com_in_idx_i, arr_j_q);

  // Cells arrive as two beats aligned to the slot
  a_in_sop_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_i.vld && in_i.sop |-> !tb_i.ph)
  else $error("msf_vomq_bank %0d: first beat outside phase 0", com_in_idx_i);

  a_in_two_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tb_i.ph && in_i.vld && in_i.sop |=> in_i.vld && !in_i.sop)
  else $error("msf_vomq_bank %0d: second beat missing", com_in_idx_i);

  a_in_no_stray :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tb_i.ph && in_i.vld |-> in_i.sop)
  else $error("msf_vomq_bank %0d: beat without a first beat", com_in_idx_i);

  // Counts stay within the VOMQ and match the pointers
  for (genvar j = 0; j < K; j++) begin : g_count_chk
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q[j]) <= DEPTH)
    else $error("msf_vomq_bank %0d: VOMQ %0d count above depth", com_in_idx_i, j);

    a_count_ptr :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptr_t'(tail_q[j] - head_q[j]) == ptr_t'(count_q[j]))
    else $error("msf_vomq_bank %0d: VOMQ %0d pointers disagree with count", com_in_idx_i, j);
  end

  // Output leaves in the scheduled slot, first beat in phase 0
  a_out_sop_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_o.vld && out_o.sop |-> !tb_i.ph)
  else $error("msf_vomq_bank %0d: output first beat outside phase 0", com_in_idx_i);
`endif

endmodule
