// Arrival-order address queue of one output

module msf_om_aq
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG     = CFG_64,
    // Entry of the CFG_64 build: flags, bank, row, class and plan
    parameter  int unsigned ENTRY_W = 2 + 4 + 7 + CLS_W + 8,
    localparam int unsigned LANES   = CFG.m,
    localparam int unsigned LANE_W  = LANES > 1 ? $clog2(LANES) : 1,
    localparam int unsigned DEPTH   = 1 << $clog2((CFG.credit_cap_max + LANES - 1) / LANES),
    localparam int unsigned ADDR_W  = DEPTH > 1 ? $clog2(DEPTH) : 1,
    localparam int unsigned POS_W   = LANE_W + ADDR_W,
    localparam int unsigned CNT_W   = POS_W + 1,
    localparam int unsigned PUSH_W  = $clog2(LANES + 1),
    localparam int unsigned CHK_W   = secded_chk_w(ENTRY_W),
    localparam int unsigned CW_W    = ENTRY_W + CHK_W
) (
    input  logic                            clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                            slot_end_i,
    // Pushes and pop take effect at the end of the slot
    input  logic [ PUSH_W-1:0]              push_cnt_i,
    input  logic [  LANES-1:0][ENTRY_W-1:0] push_entry_i,
    input  logic                            pop_i,
    output logic [ENTRY_W-1:0]              head_o,
    output logic                            head_vld_o,
    output logic                            corr_o,
    output logic                            fatal_o
);

  typedef logic [ENTRY_W-1:0] entry_t;

  logic                            slot_end;
  logic   [ POS_W-1:0]             head_q;
  logic   [ CNT_W-1:0]             count_q;
  entry_t                          head_entry_q;
  logic   [ POS_W-1:0]             next_pos;
  logic   [ POS_W-1:0]             tail_pos;
  logic   [LANE_W-1:0]             next_lane_q;
  logic   [ LANES-1:0][  CW_W-1:0] rdata;
  logic   [ LANES-1:0]             we;
  logic   [ LANES-1:0][ADDR_W-1:0] waddr;
  entry_t                          next_entry;
  logic                            next_corr;
  logic                            next_uncorr;
  logic                            use_ram;
  logic   [ CNT_W-1:0]             count_d;

  assign slot_end = slot_end_i;
  assign next_pos = head_q + POS_W'(1);
  assign tail_pos = head_q + POS_W'(count_q);

  // Spread one slot's pushes over the lanes, one write per lane
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [LANE_W-1:0] rank;
      rank     = LANE_W'(l) - tail_pos[LANE_W-1:0];
      we[l]    = slot_end && (PUSH_W'(rank) < push_cnt_i);
      waddr[l] = ADDR_W'((tail_pos + POS_W'(rank)) >> LANE_W);
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [CW_W-1:0] cw;

    msf_secded_enc #(
        .DATA_W(ENTRY_W)
    ) u_enc (
        .data_i(push_entry_i[LANE_W'(l)-tail_pos[LANE_W-1:0]]),
        .cw_o  (cw)
    );

    // Read the entry behind the head in phase 0, ready for a pop at the slot end
    msf_ram_1r1w #(
        .WIDTH(CW_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (!slot_end && (next_pos[LANE_W-1:0] == LANE_W'(l))),
        .raddr_i(next_pos[POS_W-1-:ADDR_W]),
        .rdata_o(rdata[l]),
        .we_i   (we[l]),
        .waddr_i(waddr[l]),
        .wdata_i(cw)
    );
  end

  msf_secded_dec #(
      .DATA_W(ENTRY_W)
  ) u_dec (
      .cw_i    (rdata[next_lane_q]),
      .data_o  (next_entry),
      .corr_o  (next_corr),
      .uncorr_o(next_uncorr)
  );

  assign use_ram = pop_i && (count_q >= CNT_W'(2));
  assign count_d = count_q - CNT_W'(pop_i) + CNT_W'(push_cnt_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      count_q      <= '0;
      head_entry_q <= '0;
      next_lane_q  <= '0;
    end else if (!slot_end) begin
      next_lane_q <= next_pos[LANE_W-1:0];
    end else begin
      count_q <= count_d;
      if (pop_i) begin
        head_q <= next_pos;
      end
      // A just-pushed entry becomes the head before its RAM write is readable
      if (use_ram) begin
        head_entry_q <= next_entry;
      end else if ((pop_i || count_q == '0) && push_cnt_i != '0) begin
        head_entry_q <= push_entry_i[0];
      end
    end
  end

  assign head_o     = head_entry_q;
  assign head_vld_o = count_q != '0;
  assign corr_o     = slot_end && use_ram && next_corr;
  assign fatal_o    = slot_end && use_ram && next_uncorr;

`ifndef SYNTHESIS
  a_pop_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_end && pop_i |-> count_q != '0)
  else $error("msf_om_aq: pop from an empty queue");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_end |-> count_d <= CNT_W'(LANES * DEPTH))
  else $error("msf_om_aq: queue overflow");
`endif

endmodule
