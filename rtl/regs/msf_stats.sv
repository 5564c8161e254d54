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

  // Event numbers
  localparam int unsigned EV_IN_LAST = 12;
  localparam int unsigned EV_EG_FIRST = 16;
  localparam int unsigned EV_EG_LAST = 20;
  localparam int unsigned EV_OM_PLANE_ERR = 21;
  localparam int unsigned EV_OM_FATAL = 22;
  localparam int unsigned EV_CP_FIRST = 24;
  localparam int unsigned EV_CP_LAST = 26;
  localparam int unsigned EV_OM_FIRST = 27;

  typedef logic [INC_W-1:0] inc_t;
  typedef logic [OM_ACC_W-1:0] acc_t;
  typedef logic [NUM_EV-1:0][COUNTER_W-1:0] row_t;

  // Which counters exist and how wide their accumulators are
  function automatic bit ctr_exists(input int unsigned row, input int unsigned ev);
    if (ev <= EV_IN_LAST) return row < P;
    if (ev >= EV_EG_FIRST && ev <= EV_EG_LAST) return row < P;
    if (ev >= EV_CP_FIRST && ev <= EV_CP_LAST) return row < CP;
    if (ev == EV_OM_PLANE_ERR || ev == EV_OM_FATAL || ev >= EV_OM_FIRST) return row < K;
    return 0;
  endfunction

  function automatic int unsigned acc_width(input int unsigned ev);
    if (ev == EV_OM_PLANE_ERR || ev >= EV_OM_FIRST) return OM_ACC_W;
    return ACC_W;
  endfunction

  logic [ROWS-1:0][NUM_EV-1:0][INC_W-1:0] inc;
  acc_t [ROWS-1:0][NUM_EV-1:0] acc_val;

  logic [ROW_W-1:0] drain_ptr_q;
  logic drain_rd;
  logic drain_vld_q;
  logic [ROW_W-1:0] drain_row_q;
  acc_t [NUM_EV-1:0] drain_acc_q;
  logic [ROWS-1:0] swept_q;

  logic ram_re;
  logic [ROW_W-1:0] ram_raddr;
  row_t ram_rdata;
  row_t ram_wdata;

  logic [ROW_W-1:0] rd_row;
  logic [EV_W-1:0] rd_ev;
  logic rd_in_range;
  logic rd_s1_q;
  logic rd_s2_q;
  logic rd_vld_q;
  logic [EV_W-1:0] rd_ev_q;
  logic rd_swept_q;
  logic rd_in_range_q;
  acc_t rd_acc_q;
  logic [COUNTER_W-1:0] rd_col_q;
  logic [COUNTER_W-1:0] rd_data_q;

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

  // Accumulate events in flops until the drain takes the row
  // A drained accumulator restarts from the events of the same cycle, so none
  // is lost.
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar ev = 0; ev < NUM_EV; ev++) begin : g_ev
      if (ctr_exists(row, ev)) begin : g_acc
        localparam int unsigned W = acc_width(ev);
        logic [W-1:0] acc_q;
        logic         take;

        assign take = drain_rd && drain_ptr_q == ROW_W'(row);

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            acc_q <= '0;
          end else if (take) begin
            acc_q <= W'(inc[row][ev]);
          end else begin
            acc_q <= acc_q + W'(inc[row][ev]);
          end
        end

        assign acc_val[row][ev] = acc_t'(acc_q);

`ifndef SYNTHESIS
        a_acc_no_wrap :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          !take |-> {1'b0, acc_q} + (W + 1)'(inc[row][ev]) < (W + 1)'(1 << W))
        else $error("msf_stats: accumulator %0d/%0d would wrap", row, ev);
`endif
      end else begin : g_none
        assign acc_val[row][ev] = '0;
      end
    end
  end

  // Split the read address into row and event
  assign rd_row = rd_addr_i[EV_W+:ROW_W];
  assign rd_ev = rd_addr_i[EV_W-1:0];
  assign rd_in_range = 32'(rd_addr_i[10:EV_W]) < ROWS;

  // Drain one row per cycle, pausing for a read
  assign drain_rd = !rd_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_ptr_q <= '0;
      drain_vld_q <= 1'b0;
      drain_row_q <= '0;
    end else begin
      drain_vld_q <= drain_rd;
      if (drain_rd) begin
        drain_row_q <= drain_ptr_q;
        drain_ptr_q <= 32'(drain_ptr_q) == ROWS - 1 ? '0 : drain_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_rd) drain_acc_q <= acc_val[drain_ptr_q];
  end

  // Add the drained row to the stored counters
  // Rows not yet written since reset read as zero, so the first pass of the
  // drain is the clearing sweep.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q <= '0;
    end else if (drain_vld_q) begin
      swept_q[drain_row_q] <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned ev = 0; ev < NUM_EV; ev++) begin
      ram_wdata[ev] = (swept_q[drain_row_q] ? ram_rdata[ev] : '0) + COUNTER_W'(drain_acc_q[ev]);
    end
  end

  assign ram_re = drain_rd || (rd_i && rd_in_range);
  assign ram_raddr = drain_rd ? drain_ptr_q : rd_row;

  msf_ram_1r1w #(
      .WIDTH(NUM_EV * COUNTER_W),
      .DEPTH(ROWS)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .we_i   (drain_vld_q),
      .waddr_i(drain_row_q),
      .wdata_i(ram_wdata)
  );

  // Read a counter: stored value plus what is still in flops
  // A row drained in the cycle before the read is written in the read cycle,
  // and the RAM returns its old value, so the drained amount is added here.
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
      rd_swept_q <= swept_q[rd_row];
      rd_acc_q      <= acc_val[rd_row][rd_ev]
                     + (drain_vld_q && drain_row_q == rd_row ? drain_acc_q[rd_ev] : '0);
    end
    if (rd_s1_q) begin
      rd_col_q <= rd_in_range_q && rd_swept_q ? ram_rdata[rd_ev_q] : '0;
    end
    if (rd_s2_q) begin
      rd_data_q <= rd_col_q + COUNTER_W'(rd_in_range_q ? rd_acc_q : '0);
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
`endif

endmodule
