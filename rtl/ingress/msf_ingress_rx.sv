// Ingress cell receiver

module msf_ingress_rx
  import msf_pkg::*;
#(
    parameter cfg_t CFG     = CFG_64,
    parameter type  link_t  = msf_pkg::link_t,
    parameter type  in_ev_t = msf_pkg::in_ev_t
) (
    input  logic                     clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic   [     PORT_W-1:0] port_idx_i,
    input  logic                     port_en_i,
    input  logic   [  MAX_PORTS-1:0] out_en_i,
    input  logic                     s_axis_tvalid_i,
    output logic                     s_axis_tready_o,
    input  logic   [BEAT_DATA_W-1:0] s_axis_tdata_i,
    input  logic   [  S_TUSER_W-1:0] s_axis_tuser_i,
    input  logic                     s_axis_tlast_i,
    output link_t                    cell_o,
    output in_ev_t                   ev_o
);

  localparam int unsigned P = CFG.n * CFG.k;
  localparam int unsigned TUSER_DST_W = 8;
  localparam int unsigned TUSER_CLS_W = 3;

  typedef enum logic [1:0] {
    RX_FIRST,
    RX_SECOND,
    RX_DISCARD
  } rx_state_e;

  rx_state_e                   state_q;
  logic                        ready_q;
  logic                        accept;
  logic      [TUSER_DST_W-1:0] tuser_dst;
  logic      [TUSER_CLS_W-1:0] tuser_cls;
  logic      [BEAT_DATA_W-1:0] data0_q;
  logic      [BEAT_DATA_W-1:0] data1_q;
  logic      [     PORT_W-1:0] dst_q;
  logic      [      CLS_W-1:0] cls_q;
  logic                        bad_dst_q;
  logic                        bad_cls_q;
  logic                        send0_q;
  logic                        send1_q;
  logic                        cell_ok;
  route_t                      route;
  meta_t                       meta;
  hdr_t                        hdr;
  beat_t                       beat;
  link_t                       cell_q;
  in_ev_t                      ev_d;
  in_ev_t                      ev_q;

  assign tuser_dst = s_axis_tuser_i[TUSER_DST_W-1:0];
  assign tuser_cls = s_axis_tuser_i[TUSER_DST_W+:TUSER_CLS_W];

  // Ready follows the port enable, one cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= port_en_i;
    end
  end

  assign s_axis_tready_o = ready_q;
  assign accept = s_axis_tvalid_i && ready_q;

  // Frame the beats into cells
  assign cell_ok = accept && state_q == RX_SECOND && s_axis_tlast_i && !bad_dst_q && !bad_cls_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RX_FIRST;
    end else if (accept) begin
      case (state_q)
        RX_FIRST:  state_q <= s_axis_tlast_i ? RX_FIRST : RX_SECOND;
        RX_SECOND: state_q <= s_axis_tlast_i ? RX_FIRST : RX_DISCARD;
        default:   state_q <= s_axis_tlast_i ? RX_FIRST : RX_DISCARD;
      endcase
    end
  end

  // Check the first beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data0_q   <= '0;
      dst_q     <= '0;
      cls_q     <= '0;
      bad_dst_q <= 1'b0;
      bad_cls_q <= 1'b0;
    end else if (accept && state_q == RX_FIRST) begin
      data0_q   <= s_axis_tdata_i;
      dst_q     <= tuser_dst[PORT_W-1:0];
      cls_q     <= tuser_cls[CLS_W-1:0];
      bad_dst_q <= 32'(tuser_dst) >= P || !out_en_i[tuser_dst[PORT_W-1:0]];
      bad_cls_q <= 32'(tuser_cls) >= NUM_CLS;
    end
  end

  // Keep the second beat while the first goes out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data1_q <= '0;
    end else if (cell_ok) begin
      data1_q <= s_axis_tdata_i;
    end
  end

  // Send a cell as two beats in consecutive cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send0_q <= 1'b0;
      send1_q <= 1'b0;
    end else begin
      send0_q <= cell_ok;
      send1_q <= send0_q;
    end
  end

  assign route = '{vd: 1'b0, drp: 1'b0, dst: dst_q, src: port_idx_i, cls: cls_q};
  assign meta  = '0;

  msf_hdr_enc u_hdr_enc (
      .route_i(route),
      .meta_i (meta),
      .hdr_o  (hdr)
  );

  msf_beat_enc u_beat_enc (
      .data_i(send0_q ? data0_q : data1_q),
      .beat_o(beat)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_q <= '0;
    end else begin
      cell_q.vld <= send0_q || send1_q;
      cell_q.sop <= send0_q;
      if (send0_q) begin
        cell_q.hdr <= hdr;
      end
      if (send0_q || send1_q) begin
        cell_q.beat <= beat;
      end
    end
  end

  assign cell_o = cell_q;

  // Count one reason per dropped cell
  always_comb begin
    ev_d = '0;
    if (accept) begin
      case (state_q)
        RX_FIRST: ev_d.malformed = s_axis_tlast_i;
        RX_SECOND: begin
          ev_d.malformed = !s_axis_tlast_i;
          ev_d.bad_dst   = s_axis_tlast_i && bad_dst_q;
          ev_d.bad_cls   = s_axis_tlast_i && !bad_dst_q && bad_cls_q;
        end
        default:  ev_d = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q <= ev_d;
    end
  end

  assign ev_o = ev_q;

  logic unused_tuser;
  assign unused_tuser = ^{s_axis_tuser_i[S_TUSER_W-1:TUSER_DST_W+TUSER_CLS_W]};

`ifndef SYNTHESIS
  a_axis_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axis_tvalid_i && !s_axis_tready_o && $past(
      s_axis_tvalid_i && !s_axis_tready_o
  ) |-> $stable(
      s_axis_tdata_i
  ) && $stable(
      s_axis_tlast_i
  ) && $stable(
      s_axis_tuser_i
  ))
  else $error("msf_ingress_rx: beat changed while waiting for ready");

  msf_link_check u_link_check (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .vld_i (cell_o.vld),
      .sop_i (cell_o.sop)
  );

  a_one_reason :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {ev_o.malformed, ev_o.bad_dst, ev_o.bad_cls}
  ))
  else $error("msf_ingress_rx: more than one drop reason for a cell");

  a_send_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(send0_q && send1_q))
  else $error("msf_ingress_rx: two cells overlap on the output");
`endif

endmodule
