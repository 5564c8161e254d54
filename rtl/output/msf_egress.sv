// Egress port

module msf_egress
  import msf_pkg::*;
#(
    parameter cfg_t CFG     = CFG_64,
    parameter type  link_t  = msf_pkg::link_t,
    parameter type  eg_ev_t = msf_pkg::eg_ev_t,
    parameter type  pace_t  = msf_pkg::eg_pace_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic   [     PORT_W-1:0] port_idx_i,
    input  logic                     port_en_i,
    input  link_t                    om_i,
    output logic                     rdy_o,
    output pace_t                    pace_o,
    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output logic   [BEAT_DATA_W-1:0] m_axis_tdata_o,
    output logic   [  M_TUSER_W-1:0] m_axis_tuser_o,
    output logic                     m_axis_tlast_o,
    output eg_ev_t                   ev_o
);

  localparam int unsigned NumPorts = CFG.n * CFG.k;
  localparam int unsigned FlowCount = NumPorts * NUM_CLS;
  localparam int unsigned FlowW = $clog2(FlowCount);
  localparam int unsigned FifoDepth = CFG.eg_fifo_cells;
  localparam int unsigned CountW = $clog2(FifoDepth + 1);
  localparam int unsigned SlotW = FifoDepth > 1 ? $clog2(FifoDepth) : 1;
  localparam int unsigned BeatAddrW = SlotW + 1;
  localparam logic [SlotW-1:0] LastSlot = SlotW'(FifoDepth - 1);
  localparam int unsigned RdyRoom = 4;
  localparam logic [SEQ_W-1:0] SeqHalf = SEQ_W'(1) << (SEQ_W - 1);

  typedef struct packed {
    logic [PORT_W-1:0] src;
    logic [CLS_W-1:0]  cls;
    logic              err;
    logic              gap;
  } eg_cell_t;

  typedef enum logic [1:0] {
    INIT_CLEAR,
    INIT_DONE
  } init_state_e;

  init_state_e                   init_state_q;
  logic        [      FlowW-1:0] init_addr_q;

  route_t                        hdr_route;
  meta_t                         hdr_meta;
  logic                          hdr_route_ok;
  logic                          hdr_meta_ok;
  // Corrected single-bit errors have no egress counter, and the beats are
  // stored as received and decoded on the way out
  // verilator lint_off UNUSEDSIGNAL
  logic                          hdr_corr;
  logic                          beat_corr;
  beat_t                         beat_fixed;
  logic        [BEAT_DATA_W-1:0] beat_data;
  logic                          out_corr;
  beat_t                         out_fixed;
  // verilator lint_on UNUSEDSIGNAL
  logic                          beat_uncorr;
  logic                          first_beat;
  logic                          second_beat;
  logic                          hdr_good;
  logic        [      FlowW-1:0] flow_idx;

  // First-beat stage
  logic                          head_vld_q;
  logic                          head_good_q;
  logic        [      FlowW-1:0] head_flow_q;
  logic        [     PORT_W-1:0] head_src_q;
  logic        [      CLS_W-1:0] head_cls_q;
  meta_t                         head_meta_q;
  logic                          head_uncorr_q;
  logic                          byp_hit_q;
  logic        [      SEQ_W-1:0] byp_seq_q;

  logic        [      SEQ_W-1:0] exp_rdata;
  logic        [      SEQ_W-1:0] expected;
  logic        [      SEQ_W-1:0] seq_ahead;
  logic                          decide;
  logic                          seq_ok;
  logic                          seq_gap;
  logic                          deliver;
  logic                          drop_hdr;
  logic                          drop_old;

  logic                          tbl_re;
  logic                          tbl_we;
  logic        [      FlowW-1:0] tbl_waddr;
  logic        [      SEQ_W-1:0] tbl_wdata;

  eg_cell_t                      push_cell;
  eg_cell_t                      head_cell;
  logic                          fifo_full;
  logic                          fifo_empty;
  logic                          fifo_pop;
  logic        [     CountW-1:0] fifo_count;

  logic        [      SlotW-1:0] wr_slot_q;
  logic        [      SlotW-1:0] rd_slot_q;
  logic                          beat_we;
  logic        [  BeatAddrW-1:0] beat_waddr;
  logic                          beat_re;
  logic        [  BeatAddrW-1:0] beat_raddr;
  beat_t                         out_beat;
  logic        [BEAT_DATA_W-1:0] out_data;
  logic                          out_uncorr;
  logic                          first_err_q;
  logic                          cell_err;

  logic        [     CountW-1:0] held_q;
  logic        [     CountW-1:0] held_next;
  logic                          rdy_q;
  pace_t                         pace_q;

  logic                          second_sel_q;
  logic                          tvalid;
  logic                          beat_taken;
  logic                          offer_q;

  // Clear the sequence table after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_state_q <= INIT_CLEAR;
      init_addr_q  <= '0;
    end else if (init_state_q == INIT_CLEAR) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (32'(init_addr_q) == FlowCount - 1) begin
        init_state_q <= INIT_DONE;
      end
    end
  end

  // Decode the header and the beat
  msf_hdr_dec u_hdr_dec (
      .hdr_i     (om_i.hdr),
      .route_o   (hdr_route),
      .meta_o    (hdr_meta),
      .route_ok_o(hdr_route_ok),
      .meta_ok_o (hdr_meta_ok),
      .corr_o    (hdr_corr)
  );

  msf_beat_dec u_beat_dec (
      .beat_i  (om_i.beat),
      .data_o  (beat_data),
      .beat_o  (beat_fixed),
      .corr_o  (beat_corr),
      .uncorr_o(beat_uncorr)
  );

  assign first_beat = om_i.vld && om_i.sop;
  assign second_beat = om_i.vld && !om_i.sop;

  // Screen the routing fields
  assign hdr_good = hdr_route_ok && hdr_meta_ok && !hdr_route.vd && !hdr_route.drp
                 && hdr_route.dst == port_idx_i && 32'(hdr_route.src) < NumPorts;
  assign flow_idx = FlowW'({hdr_route.src, hdr_route.cls});

  // Read the expected number with the first beat
  assign tbl_re = first_beat && hdr_good;

  msf_ram_1r1w #(
      .WIDTH(SEQ_W),
      .DEPTH(FlowCount)
  ) u_seq_tbl (
      .clk_i  (clk_i),
      .re_i   (tbl_re),
      .raddr_i(flow_idx),
      .rdata_o(exp_rdata),
      .we_i   (tbl_we),
      .waddr_i(tbl_waddr),
      .wdata_i(tbl_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_vld_q  <= 1'b0;
      head_good_q <= 1'b0;
      byp_hit_q   <= 1'b0;
    end else begin
      head_vld_q  <= first_beat;
      head_good_q <= hdr_good;
      byp_hit_q   <= tbl_we && tbl_re && tbl_waddr == flow_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_beat) begin
      head_flow_q   <= flow_idx;
      head_src_q    <= hdr_route.src;
      head_cls_q    <= hdr_route.cls;
      head_meta_q   <= hdr_meta;
      head_uncorr_q <= beat_uncorr;
      byp_seq_q     <= tbl_wdata;
    end
  end

  // Judge the sequence number with the second beat
  // A write in the cycle of the read returns the old entry, so the written
  // value is taken instead.
  assign decide = head_vld_q;
  assign expected = byp_hit_q ? byp_seq_q : exp_rdata;
  assign seq_ahead = head_meta_q.seq - expected;
  assign seq_ok = seq_ahead < SeqHalf;
  assign seq_gap = seq_ahead != '0;

  assign drop_hdr = decide && !head_good_q;
  assign drop_old = decide && head_good_q && !seq_ok;
  assign deliver = decide && head_good_q && seq_ok;

  // Write the next expected number, or clear the table
  always_comb begin
    if (init_state_q == INIT_CLEAR) begin
      tbl_we    = 1'b1;
      tbl_waddr = init_addr_q;
      tbl_wdata = '0;
    end else begin
      tbl_we    = deliver;
      tbl_waddr = head_flow_q;
      tbl_wdata = head_meta_q.seq + 1'b1;
    end
  end

  // Store both beats as they arrive
  // The first beat goes into the free slot at the write pointer before the
  // sequence check, and the slot is only taken when the cell is delivered.
  assign beat_we    = (first_beat && hdr_good) || (second_beat && head_good_q);
  assign beat_waddr = {wr_slot_q, second_beat};

  msf_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(2 * FifoDepth)
  ) u_beat_ram (
      .clk_i  (clk_i),
      .re_i   (beat_re),
      .raddr_i(beat_raddr),
      .rdata_o(out_beat),
      .we_i   (beat_we),
      .waddr_i(beat_waddr),
      .wdata_i(om_i.beat)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_q <= '0;
      rd_slot_q <= '0;
    end else begin
      if (deliver) begin
        wr_slot_q <= (wr_slot_q == LastSlot) ? '0 : wr_slot_q + 1'b1;
      end
      if (fifo_pop) begin
        rd_slot_q <= (rd_slot_q == LastSlot) ? '0 : rd_slot_q + 1'b1;
      end
    end
  end

  // Queue the delivered cell's sideband
  always_comb begin
    push_cell.src = head_src_q;
    push_cell.cls = head_cls_q;
    push_cell.err = head_meta_q.err || head_uncorr_q || beat_uncorr;
    push_cell.gap = seq_gap;
  end

  msf_fifo #(
      .T    (eg_cell_t),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (deliver),
      .data_i (push_cell),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (head_cell),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  // Count cells held from first beat to output
  always_comb begin
    held_next = held_q;
    if (first_beat) begin
      held_next = held_next + 1'b1;
    end
    if (drop_hdr || drop_old) begin
      held_next = held_next - 1'b1;
    end
    if (fifo_pop) begin
      held_next = held_next - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      rdy_q  <= 1'b0;
    end else begin
      held_q <= held_next;
      rdy_q  <= init_state_q == INIT_DONE && 32'(held_next) + RdyRoom <= FifoDepth;
    end
  end

  assign rdy_o = rdy_q;

  // Report the fill level, each drained cell and each cell taken from the OM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pace_q <= '0;
    end else begin
      pace_q.level <= $bits(pace_q.level)'(held_next);
      pace_q.drain <= fifo_pop;
      pace_q.take  <= first_beat && hdr_good;
      pace_q.src   <= hdr_route.src;
    end
  end

  assign pace_o = pace_q;

  // Drive the stream, one beat at a time
  // A beat once offered stays offered until taken, even if the port is
  // disabled meanwhile, as AXI4-Stream requires.
  assign tvalid = !fifo_empty && (port_en_i || offer_q);
  assign beat_taken = tvalid && m_axis_tready_i;
  assign fifo_pop = beat_taken && second_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_sel_q <= 1'b0;
      offer_q      <= 1'b0;
      first_err_q  <= 1'b0;
    end else begin
      offer_q <= tvalid && !m_axis_tready_i;
      if (beat_taken) begin
        second_sel_q <= !second_sel_q;
        first_err_q  <= !second_sel_q && out_uncorr;
      end
    end
  end

  // Read the beat to show next, and hold it while an offer waits
  // The slot at the read pointer is never written while it is queued, so a
  // read that repeats the address shown returns the same beat.
  always_comb begin
    beat_raddr = {rd_slot_q, second_sel_q};
    if (beat_taken) begin
      beat_raddr = second_sel_q ? {(rd_slot_q == LastSlot) ? '0 : rd_slot_q + 1'b1, 1'b0}
                 : {rd_slot_q, 1'b1};
    end
  end

  assign beat_re = !tvalid || m_axis_tready_i;

  msf_beat_dec u_out_dec (
      .beat_i  (out_beat),
      .data_o  (out_data),
      .beat_o  (out_fixed),
      .corr_o  (out_corr),
      .uncorr_o(out_uncorr)
  );

  // Mark a cell whose stored beats went bad as well
  assign cell_err = head_cell.err || first_err_q || out_uncorr;

  assign m_axis_tvalid_o = tvalid;
  assign m_axis_tdata_o = out_data;
  assign m_axis_tlast_o = second_sel_q;

  always_comb begin
    m_axis_tuser_o      = '0;
    m_axis_tuser_o[5:0] = head_cell.src;
    m_axis_tuser_o[7:6] = head_cell.cls;
    m_axis_tuser_o[8]   = cell_err;
    m_axis_tuser_o[9]   = head_cell.gap;
  end

  // Report events
  always_comb begin
    ev_o            = '0;
    ev_o.tx_cell    = fifo_pop;
    ev_o.err_marked = fifo_pop && cell_err;
    ev_o.seq_gap    = deliver && seq_gap;
    ev_o.seq_repeat = drop_old;
    ev_o.hdr_drop   = drop_hdr;
  end

`ifndef SYNTHESIS
  // Check the clear fits the fabric's reset hold
  initial begin
    assert (FlowCount <= INIT_CYCLES)
    else $fatal(1, "msf_egress: table clear longer than INIT_CYCLES");
    assert (FifoDepth < (1 << $bits(pace_o.level)))
    else $fatal(1, "msf_egress: pace level too narrow for the FIFO");
  end

  a_second_beat_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_vld_q |-> second_beat)
  else $error("%m: second beat missing");

  a_no_stray_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_beat |-> head_vld_q)
  else $error("%m: second beat without a first");

  a_no_cell_when_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_beat |-> init_state_q == INIT_DONE)
  else $error("%m: cell during table clear");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held_q) <= FifoDepth)
  else $error("%m: more cells than the FIFO holds");

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deliver |-> !fifo_full)
  else $error("%m: push into a full FIFO");

  a_slots_match_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_slot_q == rd_slot_q) == (fifo_empty || fifo_full))
  else $error("%m: beat slots disagree with the queue count");

  a_held_covers_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count <= held_q)
  else $error("%m: cell count below FIFO level");

  a_axis_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
      m_axis_tdata_o
  ) && $stable(
      m_axis_tuser_o
  ) && $stable(
      m_axis_tlast_o
  ))
  else $error("%m: beat changed before it was taken");

  a_pace_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pace_o.level) == 32'(held_q))
  else $error("%m: pace level differs from the cells held");

  a_pace_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pace_o.take == (head_vld_q && head_good_q) && (!pace_o.take || pace_o.src == head_src_q))
  else $error("%m: take report differs from the cell taken");

  a_rdy_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rdy_o |-> 32'(held_q) + RdyRoom <= FifoDepth)
  else $error("%m: ready without room for four cells");
`endif

endmodule
