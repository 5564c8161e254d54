// VOMQ bank conservation proof wrapper

module fv_vomq_bank
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_PROOF,
    localparam int unsigned K      = CFG.k,
    localparam int unsigned J_B    = $clog2(CFG.k),
    localparam int unsigned N_B    = $clog2(CFG.n),
    localparam int unsigned FREE_W = 4 + J_B + N_B + CLS_W + PORT_W
) (
    input logic              clk_i,
    input logic [FREE_W-1:0] free_i
);

  localparam int unsigned DEPTH = CFG.vomq_depth;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned MARK_BIT = SEQ_W - 1;

  typedef logic [SLOT_W_MAX-1:0] slot_t;

  // Split the free inputs
  logic arr_in;
  logic void_in;
  logic pick_now;
  logic [J_B-1:0] om_in;
  logic [N_B-1:0] port_in;
  logic [CLS_W-1:0] cls_in;
  logic [PORT_W-1:0] src_in;
  logic [J_B-1:0] idx_in;

  assign arr_in   = free_i[0];
  assign void_in  = free_i[1];
  assign pick_now = free_i[2];
  assign om_in    = free_i[4+:J_B];
  assign port_in  = free_i[4+J_B+:N_B];
  assign cls_in   = free_i[4+J_B+N_B+:CLS_W];
  assign src_in   = free_i[4+J_B+N_B+CLS_W+:PORT_W];
  assign idx_in   = J_B'(free_i[3+:J_B] ^ free_i[4+:J_B]);

  // Reset for the first cycles, then a free-running time base
  logic  rst_n;
  slot_t slot_q;
  logic  ph_q;
  tb_t   tb;

  fv_timebase u_timebase (
      .clk_i  (clk_i),
      .start_i('0),
      .rst_no (rst_n),
      .tb_o   (tb)
  );

  assign slot_q = tb.slot;
  assign ph_q   = tb.ph;

  // COM input position of the bank, any constant
  logic [J_B-1:0] idx_q;
  logic           idx_set_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!idx_set_q) idx_q <= idx_in;
    idx_set_q <= 1'b1;
  end

  // Reference counts, served before the arrival of the same logical slot
  logic arrive;
  logic mark_live_q;
  logic [K-1:0][CNT_W-1:0] ref_q;
  logic [K-1:0][CNT_W-1:0] served;
  logic [J_B-1:0] served_j;
  slot_t logic_t;

  assign logic_t  = slot_q - slot_t'(VOMQ_IN_OFS);
  assign served_j = idx_q - J_B'(logic_t);

  logic [K-1:0][CNT_W-1:0] served_arrived;

  always_comb begin
    served = ref_q;
    if (served[served_j] != '0) served[served_j] = served[served_j] - 1'b1;
    served_arrived = served;
    if (arrive) served_arrived[om_in] = served_arrived[om_in] + 1'b1;
  end

  // Arrival of the slot, only into a VOMQ with room as the allocator grants
  logic   mark;
  route_t route;
  meta_t  meta;
  hdr_t   hdr;
  logic   arrive_q;
  hdr_t   hdr_q;

  assign arrive = rst_n && !ph_q && arr_in && 32'(served[om_in]) < DEPTH;
  assign mark   = arrive && pick_now && !mark_live_q;

  always_comb begin
    route.vd = void_in;
    route.drp = 1'b0;
    route.dst = PORT_W'({om_in, port_in});
    route.src = src_in;
    route.cls = cls_in;
    meta.seq = '0;
    meta.seq[MARK_BIT] = mark;
    meta.err = 1'b0;
  end

  msf_hdr_enc u_enc (
      .route_i(route),
      .meta_i (meta),
      .hdr_o  (hdr)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      arrive_q <= 1'b0;
    end else if (!ph_q) begin
      arrive_q <= arrive;
      hdr_q    <= hdr;
    end
  end

  link_t bank_in;

  always_comb begin
    bank_in.vld  = ph_q ? arrive_q : arrive;
    bank_in.sop  = !ph_q;
    bank_in.hdr  = ph_q ? hdr_q : hdr;
    bank_in.beat = '0;
  end

  link_t bank_out;
  logic [K-1:0][5:0] bank_occ;
  slot_t bank_occ_slot;

  // The proof counts no bank events
  // verilator lint_off PINCONNECTEMPTY
  msf_vomq_bank #(
      .CFG(CFG)
  ) u_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .com_in_idx_i(MOD_W'(idx_q)),
      .tb_i        (tb),
      .in_i        (bank_in),
      .out_o       (bank_out),
      .occ_o       (bank_occ),
      .occ_slot_o  (bank_occ_slot),
      .ev_o        ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Follow the marked cell to its computed departure
  slot_t  mark_dep_q;
  route_t mark_route_q;
  slot_t  ref_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ref_q        <= '0;
      ref_slot_q   <= slot_t'(0 - VOMQ_IN_OFS - 1);
      mark_live_q  <= 1'b0;
      mark_dep_q   <= '0;
      mark_route_q <= '0;
    end else begin
      if (!ph_q && bank_out.vld && bank_out.sop && bank_out.hdr.mt.m.seq[MARK_BIT]) begin
        mark_live_q <= 1'b0;
      end
      if (!ph_q) begin
        ref_q <= served_arrived;
        ref_slot_q <= logic_t;
      end
      if (mark) begin
        mark_live_q <= 1'b1;
        mark_dep_q   <= logic_t + slot_t'(32'(J_B'(idx_q - om_in - J_B'(logic_t) - 1'b1)) + 1) +
            slot_t'(K * 32'(served[om_in]));
        mark_route_q <= route;
      end
    end
  end

  // Compare the bank with the reference of the same logical slot in phase 0
  logic leave_mark;
  logic expect_mark;
  logic fields_ok;
  logic occ_ok;

  assign leave_mark  = !ph_q && bank_out.vld && bank_out.sop && bank_out.hdr.mt.m.seq[MARK_BIT];
  assign expect_mark = !ph_q && mark_live_q && slot_q == mark_dep_q + slot_t'(VOMQ_OUT_OFS);
  assign fields_ok   = !leave_mark || bank_out.hdr.ra.r == mark_route_q;
  always_comb begin
    occ_ok = bank_occ_slot == ref_slot_q;
    for (int j = 0; j < K; j++) occ_ok &= bank_occ[j] == 6'(ref_q[j]);
  end

  // Check the one-expression forms
  a_mark_slot :
  assert property (@(posedge clk_i) !rst_n || leave_mark == expect_mark);

  a_mark_fields :
  assert property (@(posedge clk_i) !rst_n || fields_ok);

  a_occ_ref :
  assert property (@(posedge clk_i) !rst_n || ph_q || occ_ok);

`ifndef FORMAL
  // Check the concurrent forms in simulation
  c_mark_slot :
  assert property (@(posedge clk_i) disable iff (!rst_n) $fell(
      mark_live_q
  ) |-> $past(
      slot_q
  ) == mark_dep_q + slot_t'(VOMQ_OUT_OFS));

  c_mark_due :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      mark_live_q |-> slot_q != mark_dep_q + slot_t'(VOMQ_OUT_OFS + 1));

  c_mark_fields :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      leave_mark |-> bank_out.hdr.ra.r == mark_route_q);

  c_occ_ref :
  assert property (@(posedge clk_i) disable iff (!rst_n) !ph_q |-> occ_ok);
`endif

endmodule
