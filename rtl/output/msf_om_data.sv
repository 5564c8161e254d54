// Output module bank-side block

module msf_om_data
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_64,
    parameter  type         link_t = msf_pkg::link_t,
    localparam int unsigned LANES  = CFG.m,
    localparam int unsigned OUTS   = CFG.n,
    localparam int unsigned BANKS  = CFG.om_banks,
    localparam int unsigned ROWS   = CFG.om_bank_rows,
    localparam int unsigned LANE_W = LANES > 1 ? $clog2(LANES) : 1,
    localparam int unsigned OUT_W  = OUTS > 1 ? $clog2(OUTS) : 1,
    localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1,
    localparam int unsigned ROW_W  = ROWS > 1 ? $clog2(ROWS) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic  [MOD_W-1:0]             om_idx_i,
    input  logic                          slot_end_i,
    input  beat_t [LANES-1:0]             in_beat_i,
    input  hdr_t  [LANES-1:0]             store_hdr_i,
    input  logic  [BANKS-1:0]             wr_en_i,
    input  logic  [BANKS-1:0][ ROW_W-1:0] wr_row_i,
    input  logic  [BANKS-1:0][LANE_W-1:0] wr_lane_i,
    input  logic  [BANKS-1:0]             rd_en_i,
    input  logic  [BANKS-1:0][ ROW_W-1:0] rd_row_i,
    input  logic  [ OUTS-1:0]             rd_out_vld_i,
    input  logic  [ OUTS-1:0][BANK_W-1:0] rd_out_bank_i,
    input  logic  [ OUTS-1:0][ CLS_W-1:0] rd_out_cls_i,
    output link_t [ OUTS-1:0]             eg_o,
    output logic  [ OUTS-1:0]             chk_corr_o,
    output logic  [ OUTS-1:0]             chk_uncorr_o,
    output logic  [ OUTS-1:0]             chk_hdr_drop_o,
    output logic  [ OUTS-1:0]             chk_mismatch_o
);

  // One stored cell
  typedef struct packed {
    hdr_t  hdr;
    beat_t first;
    beat_t second;
  } cell_row_t;

  localparam int unsigned CELL_W = $bits(cell_row_t);
  localparam int unsigned WRITE_DELAY = 3;

  logic slot_end;
  logic phase0;

  assign slot_end = slot_end_i;
  assign phase0   = !slot_end_i;

  // Hold each arriving cell until its write slot
  beat_t     [LANES-1:0] first_beat_q;
  cell_row_t [LANES-1:0] line_q       [WRITE_DELAY];

  always_ff @(posedge clk_i) begin
    if (phase0) begin
      first_beat_q <= in_beat_i;
    end else begin
      for (int a = 0; a < LANES; a++) begin
        line_q[0][a] <= '{hdr: store_hdr_i[a], first: first_beat_q[a], second: in_beat_i[a]};
      end
      for (int s = 1; s < WRITE_DELAY; s++) begin
        line_q[s] <= line_q[s-1];
      end
    end
  end

  // Banks
  cell_row_t [BANKS-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    msf_ram_sp #(
        .WIDTH(CELL_W),
        .DEPTH(ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (wr_en_i[b] || rd_en_i[b]),
        .we_i   (wr_en_i[b]),
        .addr_i (wr_en_i[b] ? wr_row_i[b] : rd_row_i[b]),
        .wdata_i(line_q[WRITE_DELAY-1][wr_lane_i[b]]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Steer each read to its output in phase 0 of slot R + 1
  logic      [OUTS-1:0]             out_vld_q;
  logic      [OUTS-1:0][BANK_W-1:0] out_bank_q;
  logic      [OUTS-1:0][ CLS_W-1:0] out_cls_q;
  logic      [OUTS-1:0]             raw_vld_q;
  cell_row_t [OUTS-1:0]             raw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_vld_q  <= '0;
      out_bank_q <= '0;
      out_cls_q  <= '0;
      raw_vld_q  <= '0;
    end else if (slot_end) begin
      out_vld_q  <= rd_out_vld_i;
      out_bank_q <= rd_out_bank_i;
      out_cls_q  <= rd_out_cls_i;
    end else begin
      raw_vld_q <= out_vld_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase0) begin
      for (int d = 0; d < OUTS; d++) begin
        raw_q[d] <= bank_rdata[out_bank_q[d]];
      end
    end
  end

  // Check and correct in phase 1 of slot R + 1, drive the egress in slot R + 2
  link_t [  OUTS-1:0] eg_q;
  beat_t [  OUTS-1:0] second_q;
  logic  [  OUTS-1:0] corr_q;
  logic  [  OUTS-1:0] uncorr_q;
  logic  [  OUTS-1:0] hdr_drop_q;
  logic  [  OUTS-1:0] mismatch_q;

  logic  [PORT_W-1:0] port_base;

  assign port_base = PORT_W'(om_idx_i) << OUT_W;

  for (genvar d = 0; d < OUTS; d++) begin : g_out
    logic [PORT_W-1:0] dst;
    route_t route;
    meta_t meta;
    meta_t meta_marked;
    logic route_ok;
    logic meta_ok;
    logic hdr_corr;
    beat_t first_fixed;
    beat_t second_fixed;
    logic first_corr;
    logic second_corr;
    logic first_uncorr;
    logic second_uncorr;
    hdr_t hdr_out;
    logic match;
    logic deliver;

    assign dst = port_base | PORT_W'(d);

    msf_hdr_dec u_hdr_dec (
        .hdr_i     (raw_q[d].hdr),
        .route_o   (route),
        .meta_o    (meta),
        .route_ok_o(route_ok),
        .meta_ok_o (meta_ok),
        .corr_o    (hdr_corr)
    );

    // verilator lint_off PINCONNECTEMPTY
    msf_beat_dec u_first_dec (
        .beat_i  (raw_q[d].first),
        .data_o  (),
        .beat_o  (first_fixed),
        .corr_o  (first_corr),
        .uncorr_o(first_uncorr)
    );

    msf_beat_dec u_second_dec (
        .beat_i  (raw_q[d].second),
        .data_o  (),
        .beat_o  (second_fixed),
        .corr_o  (second_corr),
        .uncorr_o(second_uncorr)
    );
    // verilator lint_on PINCONNECTEMPTY

    always_comb begin
      meta_marked     = meta;
      meta_marked.err = meta.err || first_uncorr || second_uncorr;
    end

    msf_hdr_enc u_hdr_enc (
        .route_i(route),
        .meta_i (meta_marked),
        .hdr_o  (hdr_out)
    );

    assign match   = (route.dst == dst) && (route.cls == out_cls_q[d]) && !route.vd && !route.drp;
    assign deliver = raw_vld_q[d] && route_ok && meta_ok && match;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        eg_q[d]       <= '0;
        corr_q[d]     <= 1'b0;
        uncorr_q[d]   <= 1'b0;
        hdr_drop_q[d] <= 1'b0;
        mismatch_q[d] <= 1'b0;
      end else if (slot_end) begin
        eg_q[d].vld   <= deliver;
        eg_q[d].sop   <= deliver;
        eg_q[d].hdr   <= hdr_out;
        eg_q[d].beat  <= first_fixed;
        corr_q[d]     <= raw_vld_q[d] && (hdr_corr || first_corr || second_corr);
        uncorr_q[d]   <= deliver && (first_uncorr || second_uncorr);
        hdr_drop_q[d] <= raw_vld_q[d] && !(route_ok && meta_ok);
        mismatch_q[d] <= raw_vld_q[d] && route_ok && meta_ok && !match;
      end else begin
        eg_q[d].sop   <= 1'b0;
        eg_q[d].beat  <= second_q[d];
        corr_q[d]     <= 1'b0;
        uncorr_q[d]   <= 1'b0;
        hdr_drop_q[d] <= 1'b0;
        mismatch_q[d] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (slot_end) begin
        second_q[d] <= second_fixed;
      end
    end
  end

  assign eg_o           = eg_q;
  assign chk_corr_o     = corr_q;
  assign chk_uncorr_o   = uncorr_q;
  assign chk_hdr_drop_o = hdr_drop_q;
  assign chk_mismatch_o = mismatch_q;

`ifndef SYNTHESIS
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_chk
    a_one_access :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_en_i[b] && rd_en_i[b]))
    else $error("msf_om_data: bank %0d read and written in one cycle", b);

    a_read_phase :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i[b] |-> slot_end)
    else $error("msf_om_data: bank %0d read outside phase 1", b);
  end

  for (genvar d = 0; d < OUTS; d++) begin : g_eg_chk
    a_two_beats :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        eg_q[d].vld && eg_q[d].sop |=> eg_q[d].vld && !eg_q[d].sop)
    else $error("msf_om_data: output %0d cell without its second beat", d);
  end
`endif

endmodule
