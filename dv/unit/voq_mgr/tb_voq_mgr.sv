// VOQ buffer manager testbench

module tb_voq_mgr;
  import msf_pkg::*;

  localparam cfg_t CFG = CFG_64;
  localparam int unsigned CELLS = CFG.ibuf_cells;
  localparam int unsigned P = CFG.n * CFG.k;
  localparam int unsigned PORT = 5;
  localparam int unsigned SLOTS_MAX = 1 << 20;

  typedef struct packed {
    hdr_t  hdr;
    beat_t b1;
    beat_t b0;
  } cell_word_t;

  // Cell as the model sees it
  class cell_c;
    logic        [BEAT_DATA_W-1:0] d0;
    logic        [BEAT_DATA_W-1:0] d1;
    int unsigned                   dst;
    int unsigned                   cls;
    int unsigned                   seq;
    beat_t                         e0;
    hdr_t                          alt_hdr;
    deq_status_e                   status;
    bit                            err;
    int                            bad_beat;  // beat with a double-bit error, or -1

    function new(int unsigned dst_in, int unsigned cls_in);
      dst = dst_in;
      cls = cls_in;
      d0 = {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
      d1 = {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
      status = DEQ_OK;
      err = 1'b0;
      bad_beat = -1;
    endfunction

    function int unsigned voq();
      return dst * NUM_CLS + cls;
    endfunction
  endclass

  typedef struct {
    bit    has_cell;
    bit    case_b;  // second beat in phase 0, first beat in the previous phase 1
    cell_c item;
    bit    has_deq;
    int    deq_voq;
  } plan_t;

  typedef struct {
    bit          vld;
    deq_status_e status;
    cell_c       item;
  } rsp_t;

  logic                          clk;
  logic                          rst_n;
  tb_t                           tb;
  logic        [            3:0] shift;
  link_t                         cell_in;
  logic                          cell_vld;
  logic                          cell_sop;
  voq_evt_t                      enq;
  voq_evt_t                      deq_req;
  deq_rsp_t                      deq_rsp;
  in_ev_t                        ev;

  // Stimulus encoders
  logic        [BEAT_DATA_W-1:0] drv_data;
  route_t                        drv_route;
  route_t                        alt_route;
  beat_t                         drv_beat;
  hdr_t                          drv_hdr;
  hdr_t                          alt_hdr;

  // Response decoders
  route_t                        rsp_route;
  meta_t                         rsp_meta;
  logic                          rsp_route_ok;
  logic                          rsp_meta_ok;
  logic                          rsp_hdr_corr;
  logic        [BEAT_DATA_W-1:0] rsp_data;
  beat_t                         unused_rsp_beat;
  logic                          rsp_beat_corr;
  logic                          rsp_beat_uncorr;

  // Model state
  cell_c                         voq_q           [  NUM_VOQ] [$];
  int unsigned                   seq_next        [  NUM_VOQ];
  bit                            len_bad         [  NUM_VOQ];
  int                            used;
  bit                            freed_at        [SLOTS_MAX];
  bit                            model_fatal;
  plan_t                         plans           [        $];
  rsp_t                          exp_rsp         [int];
  voq_evt_t                      exp_enq         [int];
  int                            slot;
  int                            total_rx;
  bit                            early_beat;
  int                            errors;

  // Expected and observed event counts
  int m_rx, m_thr, m_full, m_hdr, m_mis, m_corr, m_uncorr, m_fatal;
  int o_rx, o_thr, o_full, o_hdr, o_mis, o_corr, o_uncorr, o_fatal, o_other;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  msf_voq_mgr #(
      .CFG(CFG)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .port_idx_i    (PORT_W'(PORT)),
      .tb_i          (tb),
      .thresh_shift_i(shift),
      .cell_i        (cell_in),
      .enq_o         (enq),
      .deq_i         (deq_req),
      .deq_o         (deq_rsp),
      .ev_o          (ev)
  );

  msf_beat_enc u_drv_beat (
      .data_i(drv_data),
      .beat_o(drv_beat)
  );

  msf_hdr_enc u_drv_hdr (
      .route_i(drv_route),
      .meta_i ('0),
      .hdr_o  (drv_hdr)
  );

  msf_hdr_enc u_alt_hdr (
      .route_i(alt_route),
      .meta_i ('0),
      .hdr_o  (alt_hdr)
  );

  msf_hdr_dec u_rsp_hdr (
      .hdr_i     (deq_rsp.lnk.hdr),
      .route_o   (rsp_route),
      .meta_o    (rsp_meta),
      .route_ok_o(rsp_route_ok),
      .meta_ok_o (rsp_meta_ok),
      .corr_o    (rsp_hdr_corr)
  );

  msf_beat_dec u_rsp_beat (
      .beat_i  (deq_rsp.lnk.beat),
      .data_o  (rsp_data),
      .beat_o  (unused_rsp_beat),
      .corr_o  (rsp_beat_corr),
      .uncorr_o(rsp_beat_uncorr)
  );

  // Count events
  always @(negedge clk) begin
    if (rst_n) begin
      o_rx += int'(ev.rx_cell);
      o_thr += int'(ev.thr_drop);
      o_full += int'(ev.full_drop);
      o_hdr += int'(ev.hdr_drop);
      o_mis += int'(ev.q_mismatch);
      o_corr += int'(ev.ecc_corr);
      o_uncorr += int'(ev.ecc_uncorr);
      o_fatal += int'(ev.fatal);
      o_other += int'(ev.bad_dst | ev.bad_cls | ev.malformed | ev.void_sent | ev.plane_err);
    end
  end

  function automatic void clear_counts();
    {m_rx, m_thr, m_full, m_hdr, m_mis, m_corr, m_uncorr, m_fatal} = '0;
    {o_rx, o_thr, o_full, o_hdr, o_mis, o_corr, o_uncorr, o_fatal, o_other} = '0;
  endfunction

  function automatic void note(string msg);
    $display("%s", msg);
    $fflush();
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR slot %0d ph %0d: %s", slot, tb.ph, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // Model: in every slot the enqueue comes first, then the dequeue. A cell
  // freed by the dequeue of slot S counts as free from the enqueue of S + 2.

  function automatic void model_slot(plan_t p);
    int unsigned v;
    int free;
    int len;
    if (slot >= 2 && freed_at[slot-2]) used--;
    freed_at[slot]  = 1'b0;
    exp_enq[slot+1] = '0;

    if (p.has_cell) begin
      v    = p.item.voq();
      free = CELLS - used;
      len  = voq_q[v].size();
      if (model_fatal || free == 0) begin
        m_full++;
      end else if (len >= (free >> shift)) begin
        m_thr++;
      end else begin
        p.item.seq  = seq_next[v];
        seq_next[v] = (seq_next[v] + 1) % (1 << SEQ_W);
        voq_q[v].push_back(p.item);
        used++;
        m_rx++;
        exp_enq[slot+1] = '{vld: 1'b1, voq: VOQ_W'(v)};
      end
    end

    if (p.has_deq) begin
      v = p.deq_voq;
      if (model_fatal || voq_q[v].size() == 0 || len_bad[v]) begin
        exp_rsp[slot+DEQ_LAT] = '{vld: 1'b1, status: DEQ_EMPTY, item: null};
        if (len_bad[v] && !model_fatal) begin
          model_fatal = 1'b1;
          m_fatal++;
        end
      end else begin
        cell_c c;
        c = voq_q[v].pop_front();
        exp_rsp[slot+DEQ_LAT] = '{vld: 1'b1, status: c.status, item: c};
        freed_at[slot] = 1'b1;
        case (c.status)
          DEQ_HDR_ERR:  m_hdr++;
          DEQ_MISMATCH: m_mis++;
          default:      m_uncorr += int'(c.err);
        endcase
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks, sampled at the falling edge

  task automatic check_outputs();
    voq_evt_t e;
    rsp_t     r;
    e = exp_enq.exists(slot) ? exp_enq[slot] : '0;
    if (enq.vld !== e.vld || (e.vld && enq.voq !== e.voq))
      fail($sformatf("enq vld %b voq %0d expected vld %b voq %0d", enq.vld, enq.voq, e.vld, e.voq));

    r = exp_rsp.exists(slot) ? exp_rsp[slot] : '{vld: 1'b0, status: DEQ_EMPTY, item: null};
    if (!r.vld) begin
      if (deq_rsp.lnk.vld !== 1'b0) fail("response without a request");
      return;
    end
    if (deq_rsp.lnk.vld !== 1'b1 || deq_rsp.lnk.sop !== !tb.ph) begin
      fail($sformatf("response framing vld %b sop %b", deq_rsp.lnk.vld, deq_rsp.lnk.sop));
      return;
    end
    if (!tb.ph && deq_rsp.status !== r.status) begin
      fail($sformatf("status %s expected %s", deq_rsp.status.name(), r.status.name()));
      return;
    end
    if (r.status != DEQ_OK) return;

    if (!tb.ph) begin
      if (!rsp_route_ok || !rsp_meta_ok || rsp_hdr_corr) fail("response header code not clean");
      if (rsp_route.dst != PORT_W'(r.item.dst) || rsp_route.cls != CLS_W'(r.item.cls) ||
          rsp_route.src != PORT_W'(PORT) || rsp_route.vd || rsp_route.drp)
        fail($sformatf("route %p for cell dst %0d cls %0d", rsp_route, r.item.dst, r.item.cls));
      if (rsp_meta.seq != SEQ_W'(r.item.seq) || rsp_meta.err != r.item.err)
        fail($sformatf("meta %p expected seq %0d err %0d", rsp_meta, r.item.seq, r.item.err));
    end
    if (r.item.bad_beat == int'(tb.ph)) begin
      if (!rsp_beat_uncorr) fail("double-bit error not passed on");
    end else begin
      if (rsp_beat_corr || rsp_beat_uncorr) fail("response beat code not clean");
      if (rsp_data != (tb.ph ? r.item.d1 : r.item.d0))
        fail($sformatf("beat %0d data mismatch on voq %0d seq %0d", tb.ph, r.item.voq(), r.item.seq
             ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slot driver

  task automatic drive_beat(cell_c c, bit second);
    cell_vld = 1'b1;
    cell_sop = !second;
    drv_data = second ? c.d1 : c.d0;
    drv_route = '{
        vd: 1'b0,
        drp: 1'b0,
        dst: PORT_W'(c.dst),
        src: PORT_W'(PORT),
        cls: CLS_W'(c.cls)
    };
    alt_route = drv_route;
    alt_route.dst = PORT_W'((c.dst + 1) % P);
  endtask

  task automatic idle_beat();
    cell_vld = 1'b0;
    cell_sop = 1'b0;
    drv_data = '0;
  endtask

  // Run every slot from one process. A task would be copied into each of
  // its callers, which made the build several times longer.
  bit   slot_req;
  event slot_done;

  always begin : slot_driver
    plan_t cur;
    plan_t nxt;
    plan_t idle;
    wait (slot_req);
    slot_req = 0;
    idle = '{has_cell: 1'b0, case_b: 1'b0, item: null, has_deq: 1'b0, deq_voq: 0};
    cur = plans.size() != 0 ? plans.pop_front() : idle;
    if (cur.has_cell && cur.case_b && !early_beat) cur.case_b = 1'b0;
    early_beat = 1'b0;
    if (plans.size() != 0 && cur.has_cell && !cur.case_b && plans[0].has_cell && plans[0].case_b)
      plans[0].case_b = 1'b0;
    nxt = plans.size() != 0 ? plans[0] : idle;

    // Phase 0
    tb.ph = 1'b0;
    deq_req = cur.has_deq ? '{vld: 1'b1, voq: VOQ_W'(cur.deq_voq)} : '0;
    if (cur.has_cell) drive_beat(cur.item, cur.case_b);
    else idle_beat();
    @(negedge clk);
    if (cur.has_cell && !cur.case_b) begin
      cur.item.e0      = drv_beat;
      cur.item.alt_hdr = alt_hdr;
    end
    check_outputs();
    @(posedge clk);
    #1;

    // Phase 1
    tb.ph = 1'b1;
    if (cur.has_cell && !cur.case_b) drive_beat(cur.item, 1'b1);
    else if (nxt.has_cell && nxt.case_b) begin
      drive_beat(nxt.item, 1'b0);
      early_beat = 1'b1;
    end else idle_beat();
    @(negedge clk);
    if (nxt.has_cell && nxt.case_b) begin
      nxt.item.e0      = drv_beat;
      nxt.item.alt_hdr = alt_hdr;
    end
    check_outputs();
    @(posedge clk);
    #1;

    model_slot(cur);
    slot++;
    tb.slot = SLOT_W_MAX'(slot);
    ->slot_done;
  end

  // Hand one slot to the driver and wait for its end
  task automatic run_slot();
    slot_req = 1;
    @(slot_done);
  endtask

  task automatic run_plans();
    while (plans.size() != 0) run_slot();
  endtask

  task automatic idle_slots(int n);
    repeat (n) run_slot();
  endtask

  // ---------------------------------------------------------------------------
  // Plan helpers

  function automatic plan_t mk_plan(cell_c c, bit case_b, bit has_deq, int deq_voq);
    return '{has_cell: c != null, case_b: case_b, item: c, has_deq: has_deq, deq_voq: deq_voq};
  endfunction

  function automatic int pick_nonempty(int tries);
    int v;
    repeat (tries) begin
      v = $urandom_range(NUM_VOQ - 1);
      if (voq_q[v].size() != 0) return v;
    end
    return -1;
  endfunction

  function automatic int total_stored();
    int n = 0;
    for (int v = 0; v < NUM_VOQ; v++) n += voq_q[v].size();
    return n;
  endfunction

  // Random traffic over a set of destinations
  task automatic random_traffic(int n_slots, int cell_pct, int deq_pct, int n_dst, int n_cls);
    plan_t p;
    cell_c c;
    int v;
    repeat (n_slots) begin
      c = null;
      if ($urandom_range(99) < cell_pct)
        c = new($urandom_range(n_dst - 1) % P, $urandom_range(n_cls - 1));
      p = mk_plan(c, $urandom_range(1), 1'b0, 0);
      if ($urandom_range(99) < deq_pct) begin
        v = pick_nonempty(8);
        p.has_deq = 1'b1;
        p.deq_voq = v < 0 ? $urandom_range(NUM_VOQ - 1) : v;
      end
      plans.push_back(p);
      run_slot();
    end
  endtask

  // Dequeue everything, back to back within each VOQ
  task automatic drain();
    for (int v = 0; v < NUM_VOQ; v++) begin
      int n = voq_q[v].size();
      repeat (n) plans.push_back(mk_plan(null, 1'b0, 1'b1, v));
      run_plans();
    end
    idle_slots(DEQ_LAT + 2);
    if (total_stored() != 0) fail("model not empty after drain");
  endtask

  task automatic check_counts(string phase);
    idle_slots(12);
    $display("  %s: rx %0d thr %0d full %0d hdr %0d mis %0d corr %0d uncorr %0d fatal %0d", phase,
             o_rx, o_thr, o_full, o_hdr, o_mis, o_corr, o_uncorr, o_fatal);
    if (o_rx != m_rx) fail($sformatf("rx_cell %0d expected %0d", o_rx, m_rx));
    if (o_thr != m_thr) fail($sformatf("thr_drop %0d expected %0d", o_thr, m_thr));
    if (o_full != m_full) fail($sformatf("full_drop %0d expected %0d", o_full, m_full));
    if (o_hdr != m_hdr) fail($sformatf("hdr_drop %0d expected %0d", o_hdr, m_hdr));
    if (o_mis != m_mis) fail($sformatf("q_mismatch %0d expected %0d", o_mis, m_mis));
    if (o_uncorr != m_uncorr) fail($sformatf("ecc_uncorr %0d expected %0d", o_uncorr, m_uncorr));
    if (o_fatal != m_fatal) fail($sformatf("fatal %0d expected %0d", o_fatal, m_fatal));
    if (o_other != 0) fail("receiver or scheduler event raised by the VOQ manager");
  endtask

  // ---------------------------------------------------------------------------
  // Memory injection through the RAM wrappers

  function automatic int find_cell(cell_c c);
    cell_word_t w;
    for (int a = 0; a < CELLS; a++) begin
      w = dut.u_cell_ram.g_flops.mem[a];
      if (w.b0 == c.e0) return a;
    end
    return -1;
  endfunction

  function automatic void flip_cell_bit(int a, int bit_idx);
    cell_word_t w;
    w = dut.u_cell_ram.g_flops.mem[a];
    w[bit_idx] = ~w[bit_idx];
    dut.u_cell_ram.g_flops.mem[a] = w;
  endfunction

  // ---------------------------------------------------------------------------
  // Test phases

  task automatic test_random();
    note("phase random: mixed traffic, shift 2");
    shift = 4'd2;
    random_traffic(6000, 95, 90, 24, 4);
    random_traffic(3000, 95, 97, P, 4);
    drain();
    check_counts("random");
    if (m_rx < 5000) fail("random traffic admitted too few cells");
  endtask

  task automatic test_thresholds();
    int thr_before;
    note("phase thresholds: shifts 0 to 4 on hot VOQs");
    for (int s = 0; s <= 4; s++) begin
      shift = 4'(s);
      thr_before = m_thr;
      random_traffic(2500, 100, 40, 2, 2);
      drain();
      $display("  shift %0d: %0d threshold drops", s, m_thr - thr_before);
      if (m_thr == thr_before) fail($sformatf("no threshold drop at shift %0d", s));
    end
    check_counts("thresholds");
  endtask

  task automatic test_full();
    cell_c c;
    int full_before;
    note("phase full buffer");
    shift = 4'd0;
    full_before = m_full;
    for (int i = 0; i < 1300; i++) begin
      c = new((i % 192) / NUM_CLS, (i % 192) % NUM_CLS);
      plans.push_back(mk_plan(c, i % 3 == 0, 1'b0, 0));
    end
    for (int v = 192; v < NUM_VOQ; v++) begin
      c = new(v / NUM_CLS, v % NUM_CLS);
      plans.push_back(mk_plan(c, v % 2 == 0, 1'b0, 0));
    end
    run_plans();
    idle_slots(4);
    $display("  stored %0d cells, %0d full drops", total_stored(), m_full - full_before);
    if (total_stored() != CELLS) fail("buffer not filled");
    if (m_full == full_before) fail("no full drop");
    if (dut.free_cnt_q != 0) fail("free count not zero with the buffer full");
    drain();
    if (dut.free_cnt_q != CELLS) fail("free count not restored after drain");
    check_counts("full");
  endtask

  // Enqueue and dequeue of one VOQ in one slot, and back-to-back dequeues
  task automatic test_same_slot();
    int v;
    cell_c c;
    note("phase same-slot enqueue and dequeue, back-to-back dequeues");
    shift = 4'd0;
    for (int depth = 0; depth < 3; depth++) begin
      for (int cb = 0; cb < 2; cb++) begin
        v = 4 * (depth * 2 + cb) + 1;
        repeat (depth) begin
          c = new(v / NUM_CLS, v % NUM_CLS);
          plans.push_back(mk_plan(c, cb[0], 1'b0, 0));
        end
        c = new(v / NUM_CLS, v % NUM_CLS);
        plans.push_back(mk_plan(c, cb[0], 1'b1, v));
        repeat (depth + 2) plans.push_back(mk_plan(null, 1'b0, 1'b1, v));
        run_plans();
      end
    end

    // One VOQ streamed at full rate, each cell dequeued in its own slot
    v = 77;
    for (int i = 0; i < 200; i++) begin
      c = new(v / NUM_CLS, v % NUM_CLS);
      plans.push_back(mk_plan(c, i % 5 == 0, 1'b1, v));
    end
    run_plans();

    // Build a backlog, then dequeue it back to back while cells keep arriving
    for (int i = 0; i < 40; i++) begin
      c = new(v / NUM_CLS, v % NUM_CLS);
      plans.push_back(mk_plan(c, i % 2 == 0, 1'b0, 0));
    end
    for (int i = 0; i < 60; i++) begin
      c = null;
      if (i % 3 == 0) c = new(v / NUM_CLS, v % NUM_CLS);
      plans.push_back(mk_plan(c, 1'b0, 1'b1, v));
    end
    run_plans();
    drain();
    check_counts("same slot");
  endtask

  // Corrupt stored cells between enqueue and dequeue
  task automatic test_cell_errors();
    cell_c cells[$];
    cell_c c;
    int a;
    int corr_before;
    int corr_expected;
    note("phase stored cell errors");
    shift = 4'd0;
    idle_slots(12);
    corr_before   = o_corr;
    corr_expected = 0;
    if (corr_before != 0) fail($sformatf("%0d corrections before any injection", corr_before));
    for (int i = 0; i < 24; i++) begin
      c = new(10 + i % 6, i % NUM_CLS);
      cells.push_back(c);
      plans.push_back(mk_plan(c, i % 2 == 1, 1'b0, 0));
    end
    run_plans();
    idle_slots(2);
    foreach (cells[i]) begin
      a = find_cell(cells[i]);
      if (a < 0) begin
        fail("stored cell not found");
        continue;
      end
      case (i % 8)
        0: begin
          // Both routing copies uncorrectable
          flip_cell_bit(a, 2 * BEAT_W + HDR_W - 3);
          flip_cell_bit(a, 2 * BEAT_W + HDR_W - 5);
          flip_cell_bit(a, 2 * BEAT_W + META_W + META_CHK_W + ROUTE_W);
          flip_cell_bit(a, 2 * BEAT_W + META_W + META_CHK_W + ROUTE_W + 2);
          cells[i].status = DEQ_HDR_ERR;
        end
        1: begin
          // A clean header for another destination
          cell_word_t w;
          w = dut.u_cell_ram.g_flops.mem[a];
          w.hdr = cells[i].alt_hdr;
          dut.u_cell_ram.g_flops.mem[a] = w;
          cells[i].status = DEQ_MISMATCH;
        end
        2: begin
          flip_cell_bit(a, $urandom_range(BEAT_W - 1));
          corr_expected++;
        end
        3: begin
          flip_cell_bit(a, BEAT_W + $urandom_range(BEAT_W - 1));
          corr_expected++;
        end
        4: begin
          flip_cell_bit(a, 2 * BEAT_W + $urandom_range(HDR_W - 1));
          corr_expected++;
        end
        5: begin
          // Double-bit error in one word of the second beat
          flip_cell_bit(a, BEAT_W + 3);
          flip_cell_bit(a, BEAT_W + 40);
          cells[i].err      = 1'b1;
          cells[i].bad_beat = 1;
        end
        6: begin
          flip_cell_bit(a, 7);
          flip_cell_bit(a, BEAT_W + 100);
          flip_cell_bit(a, 2 * BEAT_W + 9);
          corr_expected += 3;
        end
        default: ;
      endcase
    end
    drain();
    check_counts("cell errors");
    m_corr = corr_before + corr_expected;
    if (o_corr != m_corr) fail($sformatf("ecc_corr %0d expected %0d", o_corr, m_corr));
  endtask

  // Single-bit errors in every state memory
  task automatic test_table_errors();
    cell_c c;
    int corr_before;
    int a;
    int vs[$];
    note("phase state memory single-bit errors");
    shift = 4'd1;
    random_traffic(600, 95, 30, 16, 4);
    idle_slots(4);
    corr_before = o_corr;
    for (int v = 0; v < NUM_VOQ; v++) if (voq_q[v].size() >= 2) vs.push_back(v);
    if (vs.size() < 8) fail("too few VOQs with a backlog");
    foreach (vs[i]) begin
      int v = vs[i];
      case (i % 4)
        0: dut.u_len.u_ram.g_flops.mem[v][$urandom_range(15)] ^= 1'b1;
        1: dut.u_seq.u_ram.g_flops.mem[v][$urandom_range(21)] ^= 1'b1;
        2: dut.u_head.u_ram.g_flops.mem[v][$urandom_range(14)] ^= 1'b1;
        default: dut.u_tail.u_ram.g_flops.mem[v][$urandom_range(14)] ^= 1'b1;
      endcase
      foreach (voq_q[v][j]) begin
        a = find_cell(voq_q[v][j]);
        if (a >= 0 && j % 2 == 0) dut.u_link.u_ram.g_flops.mem[a][$urandom_range(14)] ^= 1'b1;
      end
    end
    for (int i = 0; i < CELLS; i++) dut.u_free.u_ram.g_flops.mem[i][$urandom_range(14)] ^= 1'b1;
    random_traffic(1500, 95, 90, 16, 4);
    drain();
    check_counts("state errors");
    $display("  %0d corrections counted", o_corr - corr_before);
    if (o_corr - corr_before < vs.size()) fail("too few corrections counted");
  endtask

  // An uncorrectable length entry stops the port
  task automatic test_fatal();
    cell_c c;
    int v = 9;
    note("phase fatal state error");
    shift = 4'd0;
    repeat (3) begin
      c = new(v / NUM_CLS, v % NUM_CLS);
      plans.push_back(mk_plan(c, 1'b0, 1'b0, 0));
    end
    run_plans();
    idle_slots(4);
    dut.u_len.u_ram.g_flops.mem[v][2] ^= 1'b1;
    dut.u_len.u_ram.g_flops.mem[v][6] ^= 1'b1;
    len_bad[v] = 1'b1;
    plans.push_back(mk_plan(null, 1'b0, 1'b1, v));
    for (int i = 0; i < 30; i++) begin
      c = new(20 + i % 4, i % NUM_CLS);
      plans.push_back(mk_plan(c, i % 2 == 1, i % 3 == 0, (20 + i % 4) * NUM_CLS));
    end
    run_plans();
    idle_slots(6);
    for (int u = 0; u < NUM_VOQ; u++) voq_q[u].delete();
    check_counts("fatal");
    if (!model_fatal) fail("fatal not reached in the model");
  endtask

  // Reset the design and the model at a slot boundary, with cells and
  // dequeues still in flight
  task automatic apply_reset();
    rst_n    = 1'b0;
    cell_vld = 1'b0;
    cell_sop = 1'b0;
    deq_req  = '0;
    repeat (4) begin
      tb.ph = !tb.ph;
      @(posedge clk);
      #1;
    end
    for (int v = 0; v < NUM_VOQ; v++) begin
      voq_q[v].delete();
      seq_next[v] = 0;
      len_bad[v]  = 1'b0;
    end
    plans.delete();
    exp_rsp.delete();
    exp_enq.delete();
    early_beat  = 1'b0;
    used        = 0;
    model_fatal = 1'b0;
    slot += 2;
    freed_at[slot-1] = 1'b0;
    freed_at[slot-2] = 1'b0;
    total_rx += m_rx;
    clear_counts();
    rst_n = 1'b1;
  endtask

  // Reset a fatal port, reset again under traffic, then send traffic from
  // the first slot after reset
  task automatic test_reset();
    cell_c c;
    note("phase reset under traffic");
    shift = 4'd2;
    random_traffic(50, 95, 60, 16, 4);
    apply_reset();
    random_traffic(400, 95, 60, 16, 4);
    if (m_rx < 200) fail("fatal state survived reset");
    apply_reset();
    c = new(0, 3);
    plans.push_back(mk_plan(c, 1'b0, 1'b1, 3));
    c = new(0, 3);
    plans.push_back(mk_plan(c, 1'b0, 1'b1, 3));
    run_plans();
    random_traffic(1500, 95, 90, 32, 4);
    drain();
    check_counts("after reset");
    if (m_rx < 1000) fail("too few cells after reset");
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    process::self().srandom(32'd20251);
    errors      = 0;
    slot        = 0;
    total_rx    = 0;
    early_beat  = 1'b0;
    used        = 0;
    model_fatal = 1'b0;
    tb          = '0;
    shift       = '0;
    deq_req     = '0;
    cell_vld    = 1'b0;
    cell_sop    = 1'b0;
    drv_data    = '0;
    drv_route   = '0;
    alt_route   = '0;

    clear_counts();

    for (int v = 0; v < NUM_VOQ; v++) begin
      seq_next[v] = 0;
      len_bad[v]  = 1'b0;
    end

    // Keep the phase running through reset
    rst_n = 1'b0;
    repeat (4) begin
      @(posedge clk);
      #1;
      tb.ph = !tb.ph;
    end
    rst_n = 1'b1;

    test_same_slot();
    test_random();
    test_thresholds();
    test_full();
    test_cell_errors();
    test_table_errors();
    test_fatal();
    test_reset();

    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_voq_mgr: %0d slots, %0d cells admitted", slot, total_rx + m_rx);
    $finish;
  end

  assign cell_in = '{vld: cell_vld, sop: cell_sop, hdr: drv_hdr, beat: drv_beat};

endmodule
