// Output module read check

module msf_om_head
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG   = CFG_64,
    parameter  int unsigned WORDS = 2 * WORDS_PER_BEAT,
    localparam int unsigned OUTS  = CFG.n,
    localparam int unsigned OUT_W = OUTS > 1 ? $clog2(OUTS) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [MOD_W-1:0]            om_idx_i,
    input  logic                        slot_end_i,
    // Read header per output in phase 0 of slot R + 1, valid flags from its phase 1
    input  logic [ OUTS-1:0]            raw_vld_i,
    input  hdr_t [ OUTS-1:0]            raw_i,
    input  logic [ OUTS-1:0][CLS_W-1:0] rd_out_cls_i,
    // Word checks of the data slices, phase 1 of slot R + 1
    input  logic [ OUTS-1:0][WORDS-1:0] word_corr_i,
    input  logic [ OUTS-1:0][WORDS-1:0] word_uncorr_i,
    // Cell start and header per output, from phase 0 of slot R + 2
    output logic [ OUTS-1:0]            eg_vld_o,
    output logic [ OUTS-1:0]            eg_sop_o,
    output hdr_t [ OUTS-1:0]            eg_hdr_o,
    output logic [ OUTS-1:0]            chk_corr_o,
    output logic [ OUTS-1:0]            chk_uncorr_o,
    output logic [ OUTS-1:0]            chk_hdr_drop_o,
    output logic [ OUTS-1:0]            chk_mismatch_o
);

  logic slot_end;

  assign slot_end = slot_end_i;

  logic [OUTS-1:0]            raw_vld;
  hdr_t [OUTS-1:0]            raw;
  logic [OUTS-1:0][CLS_W-1:0] out_cls_q;

  assign raw_vld = raw_vld_i;

  // Register the read header at the end of phase 0
  always_ff @(posedge clk_i) begin
    if (!slot_end) begin
      raw <= raw_i;
    end
  end

  // Keep each read's queue class for the check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_cls_q <= '0;
    end else if (slot_end) begin
      out_cls_q <= rd_out_cls_i;
    end
  end

  // Check and correct in phase 1 of slot R + 1, drive the egress in slot R + 2
  logic [PORT_W-1:0] port_base;

  assign port_base = PORT_W'(om_idx_i) << OUT_W;

  for (genvar d = 0; d < OUTS; d++) begin : g_out
    logic   [PORT_W-1:0] dst;
    route_t              route;
    meta_t               meta;
    meta_t               meta_marked;
    logic                route_ok;
    logic                meta_ok;
    logic                hdr_corr;
    hdr_t                hdr_out;
    logic                match;
    logic                deliver;
    logic                data_uncorr;

    assign dst = port_base | PORT_W'(d);

    msf_hdr_dec u_hdr_dec (
        .hdr_i     (raw[d]),
        .route_o   (route),
        .meta_o    (meta),
        .route_ok_o(route_ok),
        .meta_ok_o (meta_ok),
        .corr_o    (hdr_corr)
    );

    assign data_uncorr = |word_uncorr_i[d];

    always_comb begin
      meta_marked     = meta;
      meta_marked.err = meta.err || data_uncorr;
    end

    msf_hdr_enc u_hdr_enc (
        .route_i(route),
        .meta_i (meta_marked),
        .hdr_o  (hdr_out)
    );

    assign match   = (route.dst == dst) && (route.cls == out_cls_q[d]) && !route.vd && !route.drp;
    assign deliver = raw_vld[d] && route_ok && meta_ok && match;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        eg_vld_o[d]       <= 1'b0;
        eg_sop_o[d]       <= 1'b0;
        eg_hdr_o[d]       <= '0;
        chk_corr_o[d]     <= 1'b0;
        chk_uncorr_o[d]   <= 1'b0;
        chk_hdr_drop_o[d] <= 1'b0;
        chk_mismatch_o[d] <= 1'b0;
      end else if (slot_end) begin
        eg_vld_o[d]       <= deliver;
        eg_sop_o[d]       <= deliver;
        eg_hdr_o[d]       <= hdr_out;
        chk_corr_o[d]     <= raw_vld[d] && (hdr_corr || |word_corr_i[d]);
        chk_uncorr_o[d]   <= deliver && data_uncorr;
        chk_hdr_drop_o[d] <= raw_vld[d] && !(route_ok && meta_ok);
        chk_mismatch_o[d] <= raw_vld[d] && route_ok && meta_ok && !match;
      end else begin
        eg_sop_o[d]       <= 1'b0;
        chk_corr_o[d]     <= 1'b0;
        chk_uncorr_o[d]   <= 1'b0;
        chk_hdr_drop_o[d] <= 1'b0;
        chk_mismatch_o[d] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar d = 0; d < OUTS; d++) begin : g_eg_chk
    a_two_beats :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        eg_vld_o[d] && eg_sop_o[d] |=> eg_vld_o[d] && !eg_sop_o[d])
    else $error("msf_om_head: output %0d cell without its second beat", d);
  end
`endif

endmodule
