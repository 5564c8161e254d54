// Ingress receiver testbench

module tb_ingress_rx;
  import msf_pkg::*;

  localparam cfg_t CFG = CFG_16;
  localparam int unsigned P = CFG.n * CFG.k;
  localparam int unsigned PORT = 3;

  typedef struct {
    logic [BEAT_DATA_W-1:0] data;
    logic [S_TUSER_W-1:0]   user;
    logic                   last;
  } beat_s;

  typedef struct {
    logic [BEAT_DATA_W-1:0] d0;
    logic [BEAT_DATA_W-1:0] d1;
    int unsigned            dst;
    int unsigned            cls;
  } cell_s;

  logic                     clk;
  logic                     rst_n;
  logic                     port_en;
  logic   [  MAX_PORTS-1:0] out_en;
  logic                     tvalid;
  logic                     tready;
  logic   [BEAT_DATA_W-1:0] tdata;
  logic   [  S_TUSER_W-1:0] tuser;
  logic                     tlast;
  link_t                    rx_cell;
  in_ev_t                   ev;

  route_t                   out_route;
  meta_t                    out_meta;
  logic                     out_route_ok;
  logic                     out_meta_ok;
  logic                     out_hdr_corr;
  logic   [BEAT_DATA_W-1:0] out_data;
  beat_t                    unused_out_beat;
  logic                     out_corr;
  logic                     out_uncorr;

  beat_s                    tx_q            [$];
  beat_s                    frame           [$];
  cell_s                    exp_q           [$];
  cell_s                    cur;
  int                       exp_due         [$];
  bit                       in_cell;
  logic                     exp_ready;
  int                       cycle;
  int                       gap_pct;
  int                       errors;
  int                       n_cells;
  int m_malformed, m_bad_dst, m_bad_cls;
  int o_malformed, o_bad_dst, o_bad_cls, o_other;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  msf_ingress_rx #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_idx_i     (PORT_W'(PORT)),
      .port_en_i      (port_en),
      .out_en_i       (out_en),
      .s_axis_tvalid_i(tvalid),
      .s_axis_tready_o(tready),
      .s_axis_tdata_i (tdata),
      .s_axis_tuser_i (tuser),
      .s_axis_tlast_i (tlast),
      .cell_o         (rx_cell),
      .ev_o           (ev)
  );

  msf_hdr_dec u_out_hdr (
      .hdr_i     (rx_cell.hdr),
      .route_o   (out_route),
      .meta_o    (out_meta),
      .route_ok_o(out_route_ok),
      .meta_ok_o (out_meta_ok),
      .corr_o    (out_hdr_corr)
  );

  msf_beat_dec u_out_beat (
      .beat_i  (rx_cell.beat),
      .data_o  (out_data),
      .beat_o  (unused_out_beat),
      .corr_o  (out_corr),
      .uncorr_o(out_uncorr)
  );

  // Ready follows the enable one cycle late and is low in reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) exp_ready <= 1'b0;
    else exp_ready <= port_en;
  end

  function automatic void note(string msg);
    $display("%s", msg);
    $fflush();
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic logic [BEAT_DATA_W-1:0] rand_data();
    return {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
  endfunction

  // Model: frames end at tlast; a two-beat frame is a cell, any other
  // length is one malformed cell
  function automatic void model_frame();
    int unsigned dst;
    int unsigned cls;
    cell_s c;
    dst = frame[0].user[7:0];
    cls = frame[0].user[10:8];
    if (frame.size() != 2) begin
      m_malformed++;
    end else if (dst >= P || !out_en[dst]) begin
      m_bad_dst++;
    end else if (cls >= NUM_CLS) begin
      m_bad_cls++;
    end else begin
      c = '{d0: frame[0].data, d1: frame[1].data, dst: dst, cls: cls};
      exp_q.push_back(c);
      exp_due.push_back(cycle + 2);
    end
    frame.delete();
  endfunction

  // Queue one frame of n beats
  task automatic push_frame(int n, int unsigned dst, int unsigned cls);
    beat_s b;
    for (int i = 0; i < n; i++) begin
      b.data = rand_data();
      b.user = {$urandom_range(31), 3'(cls), 8'(dst)};
      b.last = (i == n - 1);
      tx_q.push_back(b);
    end
  endtask

  function automatic void push_beat(bit last);
    beat_s b;
    b.data = rand_data();
    b.user = 16'($urandom());
    b.last = last;
    tx_q.push_back(b);
  endfunction

  // Drive the queue with random gaps and check the output every cycle
  task automatic run_cycle();
    bit accepted;
    @(negedge clk);
    accepted = tvalid && tready;
    if (tready !== exp_ready) fail($sformatf("ready %b expected %b", tready, exp_ready));
    if (tvalid && tready) begin
      frame.push_back('{data: tdata, user: tuser, last: tlast});
      if (tlast) model_frame();
    end
    if (rst_n) begin
      o_malformed += int'(ev.malformed);
      o_bad_dst += int'(ev.bad_dst);
      o_bad_cls += int'(ev.bad_cls);
      o_other     += int'(ev.rx_cell | ev.thr_drop | ev.full_drop | ev.hdr_drop |
                         ev.q_mismatch | ev.ecc_corr | ev.ecc_uncorr | ev.void_sent |
                         ev.plane_err | ev.fatal);
    end
    check_cell();
    @(posedge clk);
    #1;
    cycle++;
    if (accepted) begin
      void'(tx_q.pop_front());
      tvalid = 1'b0;
    end
    if (!tvalid && tx_q.size() != 0 && $urandom_range(99) >= gap_pct) begin
      tvalid = 1'b1;
      tdata  = tx_q[0].data;
      tuser  = tx_q[0].user;
      tlast  = tx_q[0].last;
    end
  endtask

  task automatic check_cell();
    if (!rx_cell.vld) begin
      if (in_cell) fail("second beat missing");
      in_cell = 1'b0;
      if (exp_due.size() != 0 && exp_due[0] < cycle) fail("cell late");
      return;
    end
    if (rx_cell.sop) begin
      if (in_cell) fail("first beat where the second was due");
      if (exp_q.size() == 0) begin
        fail("unexpected cell");
        return;
      end
      cur = exp_q.pop_front();
      if (exp_due.pop_front() != cycle) fail("cell not two cycles after its last beat");
      if (!out_route_ok || !out_meta_ok || out_hdr_corr) fail("header code not clean");
      if (out_route.dst != PORT_W'(cur.dst) || out_route.cls != CLS_W'(cur.cls) ||
          out_route.src != PORT_W'(PORT) || out_route.vd || out_route.drp)
        fail($sformatf("route %p expected dst %0d cls %0d", out_route, cur.dst, cur.cls));
      if (out_meta != '0) fail("metadata not zero");
      if (out_corr || out_uncorr || out_data != cur.d0) fail("first beat data");
      in_cell = 1'b1;
      n_cells++;
    end else begin
      if (!in_cell) fail("second beat without a first");
      if (out_corr || out_uncorr || out_data != cur.d1) fail("second beat data");
      in_cell = 1'b0;
    end
  endtask

  task automatic run_until_idle();
    while (tx_q.size() != 0) run_cycle();
    repeat (4) run_cycle();
  endtask

  task automatic check_counts(string phase);
    $display("  %s: cells %0d malformed %0d bad_dst %0d bad_cls %0d", phase, n_cells, o_malformed,
             o_bad_dst, o_bad_cls);
    if (o_malformed != m_malformed)
      fail($sformatf("malformed %0d expected %0d", o_malformed, m_malformed));
    if (o_bad_dst != m_bad_dst) fail($sformatf("bad_dst %0d expected %0d", o_bad_dst, m_bad_dst));
    if (o_bad_cls != m_bad_cls) fail($sformatf("bad_cls %0d expected %0d", o_bad_cls, m_bad_cls));
    if (o_other != 0) fail("VOQ or scheduler event raised by the receiver");
    if (exp_q.size() != 0) fail($sformatf("%0d cells not delivered", exp_q.size()));
  endtask

  task automatic apply_reset();
    rst_n  = 1'b0;
    tvalid = 1'b0;
    tx_q.delete();
    frame.delete();
    repeat (3) @(posedge clk);
    #1;
    // Offer a beat in the first cycle after reset
    rst_n  = 1'b1;
    tvalid = 1'b1;
    tdata  = rand_data();
    tuser  = '0;
    tlast  = 1'b0;
    @(negedge clk);
    if (tready) fail("ready in the first cycle after reset");
    @(posedge clk);
    #1;
    cycle++;
    tx_q.push_back('{data: tdata, user: tuser, last: tlast});
    push_beat(1'b1);
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    process::self().srandom(32'd4711);
    errors = 0;
    cycle = 0;
    n_cells = 0;
    in_cell = 1'b0;
    gap_pct = 0;
    port_en = 1'b1;
    out_en = '1;
    tvalid = 1'b0;
    tdata = '0;
    tuser = '0;
    tlast = 1'b0;
    {m_malformed, m_bad_dst, m_bad_cls} = '0;
    {o_malformed, o_bad_dst, o_bad_cls, o_other} = '0;

    note("phase reset: ready stays low through reset and its first cycle");
    rst_n  = 1'b0;
    tvalid = 1'b1;
    repeat (2) begin
      @(negedge clk);
      if (tready) fail("ready during reset");
    end
    tvalid = 1'b0;
    apply_reset();
    run_until_idle();
    check_counts("reset");

    note("phase back-to-back cells");
    gap_pct = 0;
    repeat (200) push_frame(2, $urandom_range(P - 1), $urandom_range(NUM_CLS - 1));
    run_until_idle();
    check_counts("back-to-back");

    note("phase gaps between beats");
    gap_pct = 60;
    repeat (200) push_frame(2, $urandom_range(P - 1), $urandom_range(NUM_CLS - 1));
    run_until_idle();
    check_counts("gaps");

    note("phase tuser errors");
    gap_pct = 30;
    out_en = '1;
    out_en[5] = 1'b0;
    for (int i = 0; i < 300; i++) begin
      case (i % 6)
        0: push_frame(2, P + $urandom_range(255 - P), $urandom_range(NUM_CLS - 1));
        1: push_frame(2, 5, $urandom_range(NUM_CLS - 1));
        2: push_frame(2, $urandom_range(P - 1), NUM_CLS + $urandom_range(3));
        3: push_frame(2, P + $urandom_range(255 - P), NUM_CLS + $urandom_range(3));
        default: push_frame(2, $urandom_range(P - 1), $urandom_range(NUM_CLS - 1));
      endcase
    end
    run_until_idle();
    check_counts("tuser errors");
    if (m_bad_dst == 0 || m_bad_cls == 0) fail("tuser errors not exercised");

    note("phase malformed cells and resynchronization");
    out_en = '1;
    for (int i = 0; i < 300; i++) begin
      gap_pct = (i % 3) * 30;
      case ($urandom_range(
          5
      ))
        0: push_frame(1, $urandom_range(P - 1), 0);
        1: push_frame(3, $urandom_range(P - 1), 1);
        2: push_frame(2 + $urandom_range(6), $urandom_range(P - 1), 2);
        default: push_frame(2, $urandom_range(P - 1), $urandom_range(NUM_CLS - 1));
      endcase
    end
    run_until_idle();
    check_counts("malformed");
    if (m_malformed < 50) fail("malformed cells not exercised");

    note("phase port disable under traffic");
    gap_pct = 20;
    repeat (300) push_frame(2, $urandom_range(P - 1), $urandom_range(NUM_CLS - 1));
    while (tx_q.size() != 0) begin
      if ($urandom_range(99) < 10) port_en = !port_en;
      run_cycle();
    end
    port_en = 1'b1;
    run_until_idle();
    check_counts("port disable");

    note("phase reset in mid-cell");
    gap_pct = 0;
    repeat (20) push_frame(2, $urandom_range(P - 1), $urandom_range(NUM_CLS - 1));
    push_frame(1, 0, 0);
    tx_q[tx_q.size()-1].last = 1'b0;
    while (tx_q.size() != 0) run_cycle();
    repeat (4) run_cycle();
    apply_reset();
    repeat (50) push_frame(2, $urandom_range(P - 1), $urandom_range(NUM_CLS - 1));
    run_until_idle();
    check_counts("reset in mid-cell");

    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_ingress_rx: %0d cells, %0d malformed, %0d bad destination, %0d bad class",
             n_cells, m_malformed, m_bad_dst, m_bad_cls);
    $finish;
  end

endmodule
