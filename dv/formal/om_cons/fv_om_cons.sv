// Output module conservation and order proof wrapper

module fv_om_cons
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_PROOF,
    parameter  int unsigned CAP    = CFG_PROOF.credit_cap_max / 2,
    localparam int unsigned LANES  = CFG.m,
    localparam int unsigned OUTS   = CFG.n,
    localparam int unsigned BANKS  = CFG.om_banks,
    localparam int unsigned OUT_W  = OUTS > 1 ? $clog2(OUTS) : 1,
    localparam int unsigned FREE_W = LANES * (2 + OUT_W + CLS_W) + 2 * OUTS
) (
    input logic              clk_i,
    input logic [FREE_W-1:0] free_i
);

  localparam int unsigned LANE_W = LANES > 1 ? $clog2(LANES) : 1;
  localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;
  // Rows per bank, at least the bound for which every write finds a bank
  localparam int unsigned SAFE_ROWS = (OUTS * CFG.credit_cap_max + BANKS - 2 * LANES + 1) /
      (BANKS - LANES + 1);
  localparam int unsigned ROWS = CFG.om_bank_rows > SAFE_ROWS ? CFG.om_bank_rows : SAFE_ROWS;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned CNT_W = $clog2(CAP + LANES + 1) + 1;
  localparam int unsigned NUM_W = 3;
  localparam int unsigned WAIT_W = 6;
  localparam logic [MOD_W-1:0] OM_IDX = MOD_W'(1);

  // Slots a ready output with queued cells may go without a departure. A cell
  // reaches eg_o six slots after it arrives, so a wait of five slots is the
  // least there is, and three more slots are allowed for reads that wait on a
  // bank or on the plan.
  localparam int unsigned READ_BOUND = 8;

  // The first cell after an output returns to its plan is planned this many
  // slots late, so the output may wait that much longer until it leaves.
  localparam int unsigned REJOIN_LEAD = 4 * CFG.k;

  typedef logic [SLOT_W_MAX-1:0] slot_t;

  // Split the free inputs
  logic [LANES-1:0] arr_in;
  logic [LANES-1:0] void_in;
  logic [LANES-1:0][OUT_W-1:0] out_in;
  logic [LANES-1:0][CLS_W-1:0] cls_in;
  logic [OUTS-1:0] credit_in;
  logic [OUTS-1:0] eg_rdy;

  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      arr_in[a]  = free_i[a*(2+OUT_W+CLS_W)];
      void_in[a] = free_i[a*(2+OUT_W+CLS_W)+1];
      out_in[a]  = free_i[a*(2+OUT_W+CLS_W)+2+:OUT_W];
      cls_in[a]  = free_i[a*(2+OUT_W+CLS_W)+2+OUT_W+:CLS_W];
    end
    credit_in = free_i[LANES*(2+OUT_W+CLS_W)+:OUTS];
    eg_rdy    = free_i[LANES*(2+OUT_W+CLS_W)+OUTS+:OUTS];
  end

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

  // Credits per output: outstanding and not yet used by an arrival
  logic [OUTS-1:0][CNT_W-1:0] outstanding_q;
  logic [OUTS-1:0][CNT_W-1:0] tokens_q;
  logic [OUTS-1:0][NUM_W-1:0] arr_num_q;
  om_out_status_t [OUTS-1:0] status;

  // Arrivals of the slot, each data cell spending a token of its output
  logic [LANES-1:0] arr_data;
  logic [LANES-1:0] arr_void;
  logic [LANES-1:0][NUM_W-1:0] arr_num;
  logic [OUTS-1:0][CNT_W-1:0] used;

  always_comb begin
    used = '0;
    for (int a = 0; a < LANES; a++) begin
      arr_data[a] = arr_in[a] && !void_in[a] && tokens_q[out_in[a]] > used[out_in[a]];
      arr_void[a] = arr_in[a] && void_in[a];
      arr_num[a]  = arr_num_q[out_in[a]] + NUM_W'(used[out_in[a]]);
      if (arr_data[a]) used[out_in[a]] = used[out_in[a]] + 1'b1;
    end
  end

  // Hold the slot's arrivals for both beats
  logic   [LANES-1:0] lane_vld_q;
  hdr_t   [LANES-1:0] lane_hdr_q;
  route_t [LANES-1:0] lane_route;
  meta_t  [LANES-1:0] lane_meta;
  hdr_t   [LANES-1:0] lane_hdr;
  link_t  [LANES-1:0] in_link;

  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      lane_route[a].vd  = arr_void[a];
      lane_route[a].drp = 1'b0;
      lane_route[a].dst = PORT_W'({OM_IDX, out_in[a]});
      lane_route[a].src = PORT_W'(a);
      lane_route[a].cls = cls_in[a];
      lane_meta[a].seq  = SEQ_W'(arr_num[a]);
      lane_meta[a].err  = 1'b0;
    end
  end

  for (genvar a = 0; a < LANES; a++) begin : g_lane
    msf_hdr_enc u_enc (
        .route_i(lane_route[a]),
        .meta_i (lane_meta[a]),
        .hdr_o  (lane_hdr[a])
    );
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      lane_vld_q <= '0;
    end else if (!ph_q) begin
      lane_vld_q <= arr_data | arr_void;
      lane_hdr_q <= lane_hdr;
    end
  end

  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      in_link[a].vld  = ph_q ? lane_vld_q[a] : arr_data[a] || arr_void[a];
      in_link[a].sop  = !ph_q;
      in_link[a].hdr  = ph_q ? lane_hdr_q[a] : lane_hdr[a];
      in_link[a].beat = '0;
    end
  end

  // Output module, with the bank interface between its control and data
  // blocks read through hierarchical references
  link_t [OUTS-1:0] eg;
  om_ev_t ev;
  logic [BANKS-1:0] wr_en;
  logic [BANKS-1:0][ROW_W-1:0] wr_row;
  logic [BANKS-1:0][LANE_W-1:0] wr_lane;
  logic [BANKS-1:0] rd_en;
  logic [BANKS-1:0][ROW_W-1:0] rd_row;
  logic [OUTS-1:0] rd_out_vld;
  logic [OUTS-1:0][BANK_W-1:0] rd_out_bank;

  msf_om #(
      .CFG(CFG)
  ) u_om (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .om_idx_i(OM_IDX),
      .tb_i    (tb),
      .in_i    (in_link),
      .eg_o    (eg),
      .eg_rdy_i(eg_rdy),
      .status_o(status),
      .ev_o    (ev)
  );

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      wr_en[b]   = u_om.wr_en[b];
      wr_row[b]  = ROW_W'(u_om.wr_row[b]);
      wr_lane[b] = u_om.wr_lane[b];
      rd_en[b]   = u_om.rd_en[b];
      rd_row[b]  = ROW_W'(u_om.rd_row[b]);
    end
    for (int d = 0; d < OUTS; d++) begin
      rd_out_vld[d]  = u_om.rd_out_vld[d];
      rd_out_bank[d] = u_om.rd_out_bank[d];
    end
  end

  // Departures at the egress links, first beat in phase 0
  logic [OUTS-1:0] leave;
  logic [OUTS-1:0][NUM_W-1:0] next_q;
  logic [OUTS-1:0][CNT_W-1:0] held_q;
  logic [OUTS-1:0][WAIT_W-1:0] wait_q;
  logic [OUTS-1:0] stop_q;
  logic [OUTS-1:0] rejoin_q;
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int d = 0; d < OUTS; d++) begin
      leave[d] = !ph_q && eg[d].vld && eg[d].sop;
      if (leave[d]) begin
        order_ok &= eg[d].hdr.mt.m.seq[NUM_W-1:0] == next_q[d] &&
            eg[d].hdr.ra.r.dst == PORT_W'({OM_IDX, OUT_W'(d)}) && !eg[d].hdr.ra.r.vd &&
            !eg[d].hdr.ra.r.drp;
      end
    end
  end

  // Step the credits, cells held and waits once per slot
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      tokens_q      <= '0;
      arr_num_q     <= '0;
      next_q        <= '0;
      held_q        <= '0;
      wait_q        <= '0;
      stop_q        <= '0;
      rejoin_q      <= '0;
    end else begin
      for (int d = 0; d < OUTS; d++) begin
        if (leave[d]) next_q[d] <= next_q[d] + 1'b1;
      end
      if (!ph_q) begin
        for (int d = 0; d < OUTS; d++) begin
          logic [CNT_W-1:0] outstanding;
          outstanding = outstanding_q[d] - CNT_W'(status[d].freed);
          if (credit_in[d] && 32'(outstanding) < CAP) begin
            outstanding_q[d] <= outstanding + 1'b1;
            tokens_q[d]      <= tokens_q[d] - used[d] + 1'b1;
          end else begin
            outstanding_q[d] <= outstanding;
            tokens_q[d]      <= tokens_q[d] - used[d];
          end
          arr_num_q[d] <= arr_num_q[d] + NUM_W'(used[d]);
          held_q[d] <= held_q[d] + used[d] - CNT_W'(leave[d]);
          if (leave[d] || held_q[d] == '0 || !eg_rdy[d]) wait_q[d] <= '0;
          else if (wait_q[d] != '1) wait_q[d] <= wait_q[d] + 1'b1;

          // Allow the rejoin lead from the fall of stop to the next departure.
          // A cell read before the return can leave in the slot the fall is
          // seen, so the fall wins over that departure.
          stop_q[d] <= status[d].stop;
          if (stop_q[d] && !status[d].stop) rejoin_q[d] <= 1'b1;
          else if (leave[d]) rejoin_q[d] <= 1'b0;
        end
      end
    end
  end

  // Tags of the arrivals on their way to the banks and in the bank rows
  typedef struct packed {
    logic             vld;
    logic [OUT_W-1:0] out;
    logic [NUM_W-1:0] num;
  } tag_t;

  localparam int unsigned WRITE_DELAY = 3;

  tag_t [LANES-1:0] arr_tag_q;
  tag_t [WRITE_DELAY-1:0][LANES-1:0] tag_line_q;
  logic [LANES-1:0] written_q;
  tag_t [BANKS-1:0][ROWS-1:0] tag_mem_q;
  tag_t [BANKS-1:0][ROWS-1:0] tag_mem_nx;
  logic [LANES-1:0] written_nx;
  logic [OUTS-1:0][NUM_W-1:0] read_next_q;
  logic write_ok;
  logic read_ok;

  always_comb begin
    tag_t [BANKS-1:0][ROWS-1:0] mem;
    logic [LANES-1:0] written;
    mem = tag_mem_q;
    written = written_q;
    write_ok = 1'b1;
    read_ok = 1'b1;

    // Each bank read of an output takes the oldest cell of that output
    if (ph_q) begin
      for (int d = 0; d < OUTS; d++) begin
        if (rd_out_vld[d]) begin
          tag_t entry;
          entry = mem[rd_out_bank[d]][rd_row[rd_out_bank[d]]];
          read_ok &= rd_en[rd_out_bank[d]] && entry.vld && entry.out == OUT_W'(d) &&
              entry.num == read_next_q[d];
          mem[rd_out_bank[d]][rd_row[rd_out_bank[d]]] = '0;
        end
      end
    end

    // Each write stores an arrival not yet written into an empty row
    for (int b = 0; b < BANKS; b++) begin
      if (wr_en[b]) begin
        write_ok &= !mem[b][wr_row[b]].vld && tag_line_q[WRITE_DELAY-1][wr_lane[b]].vld &&
            !written[wr_lane[b]];
        mem[b][wr_row[b]]   = tag_line_q[WRITE_DELAY-1][wr_lane[b]];
        written[wr_lane[b]] = 1'b1;
      end
    end

    // Every arrival is written by the end of its write slot
    if (ph_q) begin
      for (int a = 0; a < LANES; a++) write_ok &= !tag_line_q[WRITE_DELAY-1][a].vld || written[a];
    end
    tag_mem_nx = mem;
    written_nx = written;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      arr_tag_q   <= '0;
      tag_line_q  <= '0;
      written_q   <= '0;
      tag_mem_q   <= '0;
      read_next_q <= '0;
    end else begin
      tag_mem_q <= tag_mem_nx;
      for (int d = 0; d < OUTS; d++) begin
        if (ph_q && rd_out_vld[d]) read_next_q[d] <= read_next_q[d] + 1'b1;
      end
      if (!ph_q) begin
        for (int a = 0; a < LANES; a++) begin
          arr_tag_q[a] <= '{vld: arr_data[a], out: out_in[a], num: arr_num[a]};
        end
        written_q <= written_nx;
      end else begin
        tag_line_q <= {tag_line_q[WRITE_DELAY-2:0], arr_tag_q};
        written_q  <= '0;
      end
    end
  end

  // Reads of one slot never share a bank, and a read bank takes no second write
  logic read_clash;

  always_comb begin
    read_clash = 1'b0;
    for (int d = 0; d < OUTS; d++) begin
      for (int e = d + 1; e < OUTS; e++) begin
        read_clash |= rd_out_vld[d] && rd_out_vld[e] && rd_out_bank[d] == rd_out_bank[e];
      end
    end
    if (ph_q) read_clash |= |(rd_en & wr_en);
  end

  logic wait_ok;
  logic credit_ok;

  always_comb begin
    wait_ok   = 1'b1;
    credit_ok = 1'b1;
    for (int d = 0; d < OUTS; d++) begin
      wait_ok &= 32'(wait_q[d]) < READ_BOUND + (rejoin_q[d] ? REJOIN_LEAD : 0);
      credit_ok &= ph_q || CNT_W'(status[d].freed) <= outstanding_q[d];
      credit_ok &= 32'(held_q[d]) <= CAP;
    end
  end

  // Check the one-expression forms
  a_order_once :
  assert property (@(posedge clk_i) !rst_n || order_ok);

  a_write_once :
  assert property (@(posedge clk_i) !rst_n || write_ok);

  a_read_once :
  assert property (@(posedge clk_i) !rst_n || read_ok);

  a_bank_found :
  assert property (@(posedge clk_i) !rst_n || !ev.fatal);

  a_read_clash :
  assert property (@(posedge clk_i) !rst_n || !read_clash);

  a_read_bound :
  assert property (@(posedge clk_i) !rst_n || wait_ok);

  a_credit_return :
  assert property (@(posedge clk_i) !rst_n || credit_ok);

`ifndef FORMAL
  // Report the traffic of the run
  int unsigned delivered_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) delivered_q <= 0;
    else delivered_q <= delivered_q + 32'($countones(leave));
  end

  final $display("fv_om_cons: %0d cells delivered", delivered_q);

  // Check the concurrent forms in simulation
  for (genvar d = 0; d < OUTS; d++) begin : g_out
    c_order :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        leave[d] |-> eg[d].hdr.mt.m.seq[NUM_W-1:0] == next_q[d] && !eg[d].hdr.ra.r.vd);

    c_read_bound :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        !ph_q && held_q[d] != '0 && eg_rdy[d] && !leave[d]
        |=> ##1 32'(wait_q[d]) < READ_BOUND + (rejoin_q[d] ? REJOIN_LEAD : 0));

    c_credit_return :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        !ph_q |-> CNT_W'(status[d].freed) <= outstanding_q[d]);
  end

  c_write_once :
  assert property (@(posedge clk_i) disable iff (!rst_n) |wr_en |-> write_ok);

  c_written :
  assert property (@(posedge clk_i) disable iff (!rst_n) ph_q |-> write_ok);

  c_read_once :
  assert property (@(posedge clk_i) disable iff (!rst_n) ph_q && |rd_out_vld |-> read_ok);

  c_bank_found :
  assert property (@(posedge clk_i) disable iff (!rst_n) !ev.fatal);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    c_read_clash :
    assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(
        rd_out_vld & bank_users(rd_out_bank, BANK_W'(b))
    ));

    c_second_write :
    assert property (@(posedge clk_i) disable iff (!rst_n) ph_q && rd_en[b] |-> !wr_en[b]);
  end

  function automatic logic [OUTS-1:0] bank_users(input logic [OUTS-1:0][BANK_W-1:0] banks,
                                                 input logic [BANK_W-1:0] bank);
    logic [OUTS-1:0] users;
    for (int d = 0; d < OUTS; d++) users[d] = banks[d] == bank;
    return users;
  endfunction
`endif

endmodule
