// Statistics counters

module msf_stats
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_64,
    localparam int unsigned P   = CFG.n * CFG.k,
    localparam int unsigned CP  = CFG.m * CFG.k
) (
    input  logic               clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  in_ev_t [    P-1:0] in_ev_i,
    input  eg_ev_t [    P-1:0] eg_ev_i,
    input  cp_ev_t [   CP-1:0] cp_ev_i,
    input  om_ev_t [CFG.k-1:0] om_ev_i,
    input  logic               rd_i,
    input  logic   [     10:0] rd_addr_i,
    output logic               rd_vld_o,
    output logic   [     31:0] rd_data_o
);

  localparam int unsigned K = CFG.k;
  localparam int unsigned NUM_EV = 32;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned ROWS = P;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned EV_W = $clog2(NUM_EV);
  localparam int unsigned INC_W = 4;
  localparam int unsigned ACC_W = 7;
  localparam int unsigned OM_ACC_W = 11;
  localparam int unsigned AMOUNT_W = OM_ACC_W + 1;
  localparam int unsigned GROUP_ROWS = ROWS < 16 ? ROWS : 16;
  localparam int unsigned GROUPS = ROWS / GROUP_ROWS;
  localparam int unsigned LOCAL_W = GROUP_ROWS > 1 ? $clog2(GROUP_ROWS) : 1;
  localparam int unsigned EV_OM_PLANE_ERR = 21;
  localparam int unsigned EV_OM_FIRST = 27;

  typedef logic [INC_W-1:0] inc_t;
  typedef logic [OM_ACC_W-1:0] acc_t;
  typedef logic [AMOUNT_W-1:0] amount_t;
  typedef logic [NUM_EV-1:0][COUNTER_W-1:0] row_t;

  function automatic int unsigned acc_width(input int unsigned ev);
    if (ev == EV_OM_PLANE_ERR || ev >= EV_OM_FIRST) return OM_ACC_W;
    return ACC_W;
  endfunction

  // Rows of a count range that fall into a group
  function automatic int unsigned rows_in(input int unsigned total, input int unsigned first);
    if (total <= first) return 0;
    return total - first > GROUP_ROWS ? GROUP_ROWS : total - first;
  endfunction

  logic [ROWS-1:0][NUM_EV-1:0][INC_W-1:0] inc;
  acc_t [GROUPS-1:0][NUM_EV-1:0] taken;

  logic [ROW_W-1:0] drain_ptr_q;
  logic take;
  logic [ROW_W-1:0] take_row;
  logic wr_vld_q;
  logic wr_fwd_q;
  logic [ROW_W-1:0] wr_row_q;
  logic wr_swept_q;
  acc_t [NUM_EV-1:0] fresh;
  acc_t [NUM_EV-1:0] last_q;
  amount_t [NUM_EV-1:0] amount;
  logic [ROWS-1:0] swept_q;
  row_t ram_rdata;
  row_t ram_wdata;

  logic [ROW_W-1:0] rd_row;
  logic [EV_W-1:0] rd_ev;
  logic rd_in_range;
  logic rd_s1_q;
  logic rd_s2_q;
  logic rd_vld_q;
  logic [EV_W-1:0] rd_ev_q;
  logic rd_in_range_q;
  amount_t rd_amount_q;
  logic [COUNTER_W-1:0] rd_col_q;
  logic [COUNTER_W-1:0] rd_data_q;

  // Split the read address into row and event
  assign rd_row = rd_addr_i[EV_W+:ROW_W];
  assign rd_ev = rd_addr_i[EV_W-1:0];
  assign rd_in_range = 32'(rd_addr_i[10:EV_W]) < ROWS;

  // Gather each cycle's increments by row and event number
  always_comb begin
    inc = '0;
    for (int unsigned row = 0; row < P; row++) begin
      inc[row][0]  = inc_t'(in_ev_i[row].rx_cell);
      inc[row][1]  = inc_t'(in_ev_i[row].bad_dst);
      inc[row][2]  = inc_t'(in_ev_i[row].bad_cls);
      inc[row][3]  = inc_t'(in_ev_i[row].malformed);
      inc[row][4]  = inc_t'(in_ev_i[row].thr_drop);
      inc[row][5]  = inc_t'(in_ev_i[row].full_drop);
      inc[row][6]  = inc_t'(in_ev_i[row].hdr_drop);
      inc[row][7]  = inc_t'(in_ev_i[row].q_mismatch);
      inc[row][8]  = inc_t'(in_ev_i[row].ecc_corr);
      inc[row][9]  = inc_t'(in_ev_i[row].ecc_uncorr);
      inc[row][10] = inc_t'(in_ev_i[row].void_sent);
      inc[row][11] = inc_t'(in_ev_i[row].plane_err);
      inc[row][12] = inc_t'(in_ev_i[row].fatal);
      inc[row][16] = inc_t'(eg_ev_i[row].tx_cell);
      inc[row][17] = inc_t'(eg_ev_i[row].seq_gap);
      inc[row][18] = inc_t'(eg_ev_i[row].seq_repeat);
      inc[row][19] = inc_t'(eg_ev_i[row].err_marked);
      inc[row][20] = inc_t'(eg_ev_i[row].hdr_drop);
    end
    for (int unsigned row = 0; row < CP; row++) begin
      inc[row][24] = inc_t'(cp_ev_i[row].ecc_corr);
      inc[row][25] = inc_t'(cp_ev_i[row].ecc_uncorr);
      inc[row][26] = inc_t'(cp_ev_i[row].hdr_drop);
    end
    for (int unsigned row = 0; row < K; row++) begin
      inc[row][21] = om_ev_i[row].plane_err;
      inc[row][22] = inc_t'(om_ev_i[row].fatal);
      inc[row][27] = om_ev_i[row].ecc_corr;
      inc[row][28] = om_ev_i[row].ecc_uncorr;
      inc[row][29] = om_ev_i[row].hdr_drop;
      inc[row][30] = om_ev_i[row].void_drop;
      inc[row][31] = om_ev_i[row].q_mismatch;
    end
  end

  // Take the read row, or else the next row of the drain
  // A read drains its own row out of turn, so the value it returns is the
  // word written back in the next cycle and no accumulator needs a read port.
  assign take = !rd_i || rd_in_range;
  assign take_row = rd_i ? rd_row : drain_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_ptr_q <= '0;
    end else if (!rd_i) begin
      drain_ptr_q <= 32'(drain_ptr_q) == ROWS - 1 ? '0 : drain_ptr_q + 1'b1;
    end
  end

  // Accumulate events per row group
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int unsigned FIRST = group * GROUP_ROWS;

    logic group_take;

    assign group_take = take && (32'(take_row) >> LOCAL_W) == group;

    msf_stats_acc #(
        .ROWS     (GROUP_ROWS),
        .PORT_ROWS(rows_in(P, FIRST)),
        .CP_ROWS  (rows_in(CP, FIRST)),
        .OM_ROWS  (rows_in(K, FIRST)),
        .NUM_EV   (NUM_EV),
        .INC_W    (INC_W),
        .ACC_W    (OM_ACC_W)
    ) u_acc (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .inc_i     (inc[FIRST+:GROUP_ROWS]),
        .take_i    (group_take),
        .take_row_i(take_row[LOCAL_W-1:0]),
        .taken_o   (taken[group])
    );
  end

  // Track the write-back of the taken row
  // A row taken twice in a row reads its old word the second time, because
  // the RAM returns the old value while the first write lands, so the first
  // amount is added again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_vld_q   <= 1'b0;
      wr_fwd_q   <= 1'b0;
      wr_row_q   <= '0;
      wr_swept_q <= 1'b0;
    end else begin
      wr_vld_q <= take;
      wr_fwd_q <= take && wr_vld_q && wr_row_q == take_row;
      if (take) begin
        wr_row_q   <= take_row;
        wr_swept_q <= swept_q[take_row];
      end
    end
  end

  always_comb begin
    for (int unsigned ev = 0; ev < NUM_EV; ev++) begin
      fresh[ev]  = taken[32'(wr_row_q)>>LOCAL_W][ev] & acc_t'((1 << acc_width(ev)) - 1);
      amount[ev] = amount_t'(fresh[ev]) + (wr_fwd_q ? amount_t'(last_q[ev]) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_vld_q) last_q <= fresh;
  end

  // Add the taken row to the stored counters
  // Rows not yet written since reset read as zero, so the first pass of the
  // drain is the clearing sweep.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q <= '0;
    end else if (wr_vld_q) begin
      swept_q[wr_row_q] <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned ev = 0; ev < NUM_EV; ev++) begin
      ram_wdata[ev] = (wr_swept_q ? ram_rdata[ev] : '0) + COUNTER_W'(amount[ev]);
    end
  end

  msf_ram_1r1w #(
      .WIDTH     (NUM_EV * COUNTER_W),
      .DEPTH     (ROWS),
      .WDATA_FALL(1'b0),
      .WADDR_FALL(1'b1),
      .WEN_FALL  (1'b0)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (take),
      .raddr_i(take_row),
      .rdata_o(ram_rdata),
      .we_i   (wr_vld_q),
      .waddr_i(wr_row_q),
      .wdata_i(ram_wdata)
  );

  // Read a counter: the stored word plus the amount written back with it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_s1_q  <= 1'b0;
      rd_s2_q  <= 1'b0;
      rd_vld_q <= 1'b0;
    end else begin
      rd_s1_q  <= rd_i;
      rd_s2_q  <= rd_s1_q;
      rd_vld_q <= rd_s2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      rd_ev_q <= rd_ev;
      rd_in_range_q <= rd_in_range;
    end
    if (rd_s1_q) begin
      rd_col_q    <= rd_in_range_q && wr_swept_q ? ram_rdata[rd_ev_q] : '0;
      rd_amount_q <= rd_in_range_q ? amount[rd_ev_q] : '0;
    end
    if (rd_s2_q) begin
      rd_data_q <= rd_col_q + COUNTER_W'(rd_amount_q);
    end
  end

  assign rd_vld_o  = rd_vld_q;
  assign rd_data_o = rd_data_q;

`ifndef SYNTHESIS
  initial begin
    if (CP > ROWS || K > ROWS || (ROWS & (ROWS - 1)) != 0) begin
      $fatal(1, "msf_stats: counter rows must cover every index");
    end
  end

  // Reads are spaced so that every row is drained within 128 cycles
  a_read_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_i |=> !rd_i ##1 !rd_i ##1 !rd_i)
  else $error("msf_stats: reads closer than four cycles");

  a_no_read_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_i |-> !rd_s1_q && !rd_s2_q)
  else $error("msf_stats: read while another is in flight");

  a_read_writes_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_i && rd_in_range |=> wr_vld_q && wr_row_q == $past(
      rd_row
  ))
  else $error("msf_stats: read row not written back in the next cycle");
`endif

endmodule
