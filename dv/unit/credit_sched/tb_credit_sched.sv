// Credit scheduler testbench

module tb_credit_sched;
  import msf_pkg::*;

  localparam cfg_t CFG = CFG_64;
  localparam int unsigned JIdx = 2;
  localparam int unsigned N = CFG.n;
  localparam int unsigned K = CFG.k;
  localparam int unsigned P = N * K;
  localparam int unsigned PortCtrs = 2 * N * NUM_CLS + 2 * N;  // requested, returned, idle used, idle returned
  localparam int unsigned CellLat = 10;

  logic                   clk;
  logic                   rst_n;
  logic                   armed = 1'b0;  // monitors wait for the first reset
  tb_t                    tb;
  cfg_regs_t              cfg;
  req_msg_t       [N-1:0] req;
  crd_msg_t       [N-1:0] crd;
  om_out_status_t [N-1:0] status;
  logic           [  3:0] plane_err;

  msf_credit_sched #(
      .CFG(CFG)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .om_idx_i   (MOD_W'(JIdx)),
      .tb_i       (tb),
      .cfg_i      (cfg),
      .req_i      (req),
      .crd_o      (crd),
      .status_i   (status),
      .plane_err_o(plane_err)
  );

  // Start the clock once reset has reached every flop
  initial begin
    clk = 1'b0;
    #20;
    forever #5 clk = ~clk;
  end

  // Deterministic random numbers
  logic [63:0] rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state[31:0] % range);
  endfunction

  // Time base
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb <= '0;
    end else begin
      tb.ph <= !tb.ph;
      if (tb.ph) tb.slot <= tb.slot + 1'b1;
    end
  end

  // Tree arbiter against the scan arbiter
  // Both see the same random requests and advances, so their picks must match
  // every cycle. Sparse requests exercise the wrap below the pointer.
  localparam int unsigned ArbSizes = 2;
  localparam int unsigned ArbN[ArbSizes] = '{P, 5};

  logic [63:0] arb_rng_q = 64'h2545_F491_4F6C_DD1D;
  int unsigned arb_checks = 0;
  int unsigned arb_wraps = 0;

  for (genvar z = 0; z < ArbSizes; z++) begin : g_arb_chk
    localparam int unsigned AN = ArbN[z];
    localparam int unsigned AW = AN > 1 ? $clog2(AN) : 1;
    logic [AN-1:0] req;
    logic adv;
    logic [AN-1:0] gnt_dut;
    logic [AW-1:0] idx_dut;
    logic vld_dut;
    logic [AW-1:0] ref_ptr_q = '0;
    logic [AW-1:0] idx_last_q = '0;

    always_comb begin
      logic [63:0] bits;
      bits = arb_rng_q ^ (arb_rng_q >> (7 * z + 3));
      req  = AN'(bits) & AN'(bits >> 17) & AN'(bits >> 29);
      adv  = bits[61];
    end

    msf_rr_arb #(
        .N(AN)
    ) u_arb (
        .clk_i (clk),
        .rst_ni(rst_n),
        .req_i (req),
        .adv_i (adv),
        .gnt_o (gnt_dut),
        .idx_o (idx_dut),
        .vld_o (vld_dut)
    );

    // Compare with a scan from the pointer, wrapping once
    always @(posedge clk) begin
      if (!rst_n) begin
        ref_ptr_q <= '0;
      end else if (armed) begin
        int want;
        want = -1;
        for (int step = 0; step < AN && want < 0; step++) begin
          int at;
          at = (int'(ref_ptr_q) + step) % AN;
          if (req[at]) want = at;
        end
        if (vld_dut != (want >= 0) || (want >= 0 && (idx_dut != AW'(want) || gnt_dut != AN'(1) << want))
            || (want < 0 && gnt_dut != '0)) begin
          $fatal(1, "arbiter of %0d: picks %0d (valid %0b), reference picks %0d", AN, idx_dut,
                 vld_dut, want);
        end
        arb_checks++;
        if (want >= 0 && adv) begin
          ref_ptr_q <= AW'((want + 1) % AN);
          if (AW'(want) < idx_last_q) arb_wraps++;
          idx_last_q <= AW'(want);
        end
      end
    end
  end

  function automatic logic [63:0] xorshift(input logic [63:0] state);
    logic [63:0] next;
    next = state ^ (state << 13);
    next = next ^ (next >> 7);
    return next ^ (next << 17);
  endfunction

  always @(posedge clk) arb_rng_q <= xorshift(arb_rng_q);

  // Port model: counters of every source towards this OM
  int unsigned wait_cells[P][N][NUM_CLS];
  int unsigned ready_cells[P][N][NUM_CLS];
  int unsigned idle_cells[P][N][NUM_CLS];  // credited by an idle credit, not launched
  logic [CTR_W-1:0] req_ctr[P][N][NUM_CLS];
  logic [CTR_W-1:0] ret_ctr[P][N][NUM_CLS];
  logic [CTR_W-1:0] iuse_ctr[P][N];
  logic [CTR_W-1:0] iret_ctr[P][N];
  logic [CTR_W-1:0] grant_copy[P][N][NUM_CLS];
  logic [CTR_W-1:0] park_copy[P][N];
  logic [CTR_W-1:0] last_sent[P][PortCtrs];
  int unsigned visit_count[P];
  int unsigned abs_ptr[P];
  int unsigned rr_ptr[P];
  int unsigned crd_visits_since_abs[P];
  logic [N-1:0] starved_seen[P];
  int unsigned hold_since[P][N];
  int unsigned launch_ptr[P];

  // Output side: cells in flight and queued, credits issued
  int unsigned flight_arrive[$];
  int unsigned flight_out[$];
  int unsigned out_queue[N];
  int unsigned issued_grant[P][N][NUM_CLS];
  int unsigned issued_park[P][N];
  int last_evt_slot[P][N * NUM_CLS + N];
  int model_out[N];
  int unsigned freed_total[N];
  int unsigned cells_made;
  int unsigned cells_freed;
  int unsigned slot_now;
  int unsigned slot_abs;  // slot count since reset, never wraps
  int unsigned num_ports = P;
  int unsigned num_outs = N;
  int unsigned num_cls = NUM_CLS;
  int unsigned num_port_ctrs = PortCtrs;

  // Scenario controls
  int unsigned load_pct;
  logic [N-1:0] stop_out;
  int unsigned req_err_pct;
  int unsigned crd_drop_pct;
  int unsigned ret_pct;
  logic traffic_on;
  int unsigned err_sent;
  int unsigned err_seen;
  int unsigned grants_seen;
  int unsigned parks_seen;
  int unsigned abs_checked;
  int unsigned policy_log_out;
  logic [CLS_W-1:0] policy_cls[$];
  int unsigned policy_src[$];
  int unsigned flow_src;
  int unsigned flow_out;
  int unsigned flow_cls;
  int unsigned flow_cells;

  function automatic int unsigned holding(input int unsigned p, input int unsigned d);
    return int'(CTR_W'(park_copy[p][d] - iuse_ctr[p][d] - iret_ctr[p][d]));
  endfunction

  function automatic logic [CTR_W-1:0] port_value(input int unsigned p, input int unsigned x);
    if (x < N * NUM_CLS) return req_ctr[p][x/NUM_CLS][x%NUM_CLS];
    if (x < 2 * N * NUM_CLS) return ret_ctr[p][(x-N*NUM_CLS)/NUM_CLS][x%NUM_CLS];
    if (x < 2 * N * NUM_CLS + N) return iuse_ctr[p][x-2*N*NUM_CLS];
    return iret_ctr[p][x-2*N*NUM_CLS-N];
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < num_ports; p++)
    for (int d = 0; d < num_outs; d++)
    for (int c = 0; c < num_cls; c++) begin
      wait_cells[p][d][c] = 0;
      ready_cells[p][d][c] = 0;
      idle_cells[p][d][c] = 0;
      req_ctr[p][d][c] = '0;
      ret_ctr[p][d][c] = '0;
      grant_copy[p][d][c] = '0;
      issued_grant[p][d][c] = 0;
    end
    for (int p = 0; p < num_ports; p++)
    for (int d = 0; d < num_outs; d++) begin
      iuse_ctr[p][d] = '0;
      iret_ctr[p][d] = '0;
      park_copy[p][d] = '0;
      issued_park[p][d] = 0;
      hold_since[p][d] = 0;
    end
    for (int p = 0; p < num_ports; p++)
    for (int x = 0; x < num_port_ctrs; x++) last_sent[p][x] = '0;
    for (int p = 0; p < num_ports; p++)
    for (int x = 0; x < num_outs * num_cls + num_outs; x++) last_evt_slot[p][x] = -10;
    for (int p = 0; p < num_ports; p++) begin
      visit_count[p] = 0;
      abs_ptr[p] = 0;
      rr_ptr[p] = 0;
      crd_visits_since_abs[p] = 0;
      starved_seen[p] = '0;
      launch_ptr[p] = 0;
    end
    for (int d = 0; d < num_outs; d++) begin
      out_queue[d]   = 0;
      model_out[d]   = 0;
      freed_total[d] = 0;
    end
    flight_arrive.delete();
    flight_out.delete();
    cells_made  = 0;
    cells_freed = 0;
  endfunction

  // Request message encoders, one per lane
  req_body_t [N-1:0] req_body;
  req_msg_t  [N-1:0] req_cw;
  for (genvar r = 0; r < N; r++) begin : g_enc
    msf_secded_enc #(
        .DATA_W(REQ_BODY_W)
    ) u_enc (
        .data_i(req_body[r]),
        .cw_o  (req_cw[r])
    );
  end

  // Credit message decoders
  crd_body_t [N-1:0] crd_body;
  logic      [N-1:0] crd_corr;
  logic      [N-1:0] crd_uncorr;
  for (genvar s = 0; s < N; s++) begin : g_dec
    msf_secded_dec #(
        .DATA_W(CRD_BODY_W)
    ) u_dec (
        .cw_i    (crd[s]),
        .data_o  (crd_body[s]),
        .corr_o  (crd_corr[s]),
        .uncorr_o(crd_uncorr[s])
    );
  end

  // Build the message a port sends on its visit
  function automatic req_body_t port_message(input int unsigned p);
    req_body_t body;
    int unsigned x;
    logic found;
    body  = '0;
    found = 1'b0;
    if (cfg.resync_interval == 0 || visit_count[p] % cfg.resync_interval == 0) begin
      x = abs_ptr[p];
      abs_ptr[p] = (abs_ptr[p] + 1) % PortCtrs;
      body.abs = 1'b1;
      body.val = port_value(p, x);
      found = 1'b1;
    end else begin
      for (int step = 0; step < num_port_ctrs && !found; step++) begin
        int unsigned cand;
        cand = (rr_ptr[p] + step) % PortCtrs;
        if (port_value(p, cand) != last_sent[p][cand]) begin
          x = cand;
          found = 1'b1;
          rr_ptr[p] = (cand + 1) % PortCtrs;
        end
      end
      if (found) body.val = port_value(p, x) - last_sent[p][x];
    end
    visit_count[p]++;
    if (!found) return '0;
    last_sent[p][x] = port_value(p, x);
    body.vld = 1'b1;
    body.src = PORT_W'(p);
    if (x < N * NUM_CLS) begin
      body.ctr = RCTR_REQ;
      body.out = PORT_W'(JIdx * N + x / NUM_CLS);
      body.cls = CLS_W'(x % NUM_CLS);
    end else if (x < 2 * N * NUM_CLS) begin
      body.ctr = RCTR_RET;
      body.out = PORT_W'(JIdx * N + (x - N * NUM_CLS) / NUM_CLS);
      body.cls = CLS_W'(x % NUM_CLS);
    end else if (x < 2 * N * NUM_CLS + N) begin
      body.ctr = RCTR_IUSE;
      body.out = PORT_W'(JIdx * N + x - 2 * N * NUM_CLS);
    end else begin
      body.ctr = RCTR_IRET;
      body.out = PORT_W'(JIdx * N + x - 2 * N * NUM_CLS - N);
    end
    return body;
  endfunction

  // Give granted credits to waiting cells, return any extra
  function automatic void take_grant(input int unsigned p, input int unsigned d,
                                     input int unsigned c, input int unsigned amount);
    int unsigned used;
    used = (amount < wait_cells[p][d][c]) ? amount : wait_cells[p][d][c];
    wait_cells[p][d][c] -= used;
    ready_cells[p][d][c] += used;
    if (amount > used) begin
      ret_ctr[p][d][c] += CTR_W'(amount - used);
      model_out[d] -= int'(amount - used);
    end
  endfunction

  // Apply one credit message at its port
  function automatic void port_credit(input int unsigned s);
    crd_body_t body;
    int unsigned p;
    int unsigned d;
    int unsigned c;
    logic [CTR_W-1:0] delta;
    body = crd_body[s];
    p = ((JIdx + K - (slot_now % K)) % K) * N + s;
    if (crd_corr[s] || crd_uncorr[s]) $fatal(1, "credit lane %0d: bad code", s);
    if (!body.vld) begin
      if (crd[s] != '0) $fatal(1, "credit lane %0d: idle lane not all zero", s);
      crd_visits_since_abs[p]++;
      return;
    end
    if (32'(body.dst) != p) $fatal(1, "credit lane %0d: dst %0d, want %0d", s, body.dst, p);
    if (32'(body.out) / N != JIdx) $fatal(1, "credit message for output %0d", body.out);
    d = 32'(body.out) % N;
    c = body.cls;
    crd_visits_since_abs[p] = body.abs ? 0 : crd_visits_since_abs[p] + 1;
    starved_seen[p] = body.starved[N-1:0];

    // Check absolute values against the credits issued before the message was built
    if (body.abs) begin
      int unsigned want;
      int unsigned slot_built;
      slot_built = slot_now - 1;
      if (body.ctr == CCTR_GRANT) begin
        want = issued_grant[p][d][c];
        if (last_evt_slot[p][d*NUM_CLS+c] == int'(slot_built)) want--;
      end else begin
        want = issued_park[p][d];
        if (last_evt_slot[p][N*NUM_CLS+d] == int'(slot_built)) want--;
      end
      if (body.val != CTR_W'(want)) begin
        $fatal(1, "slot %0d: absolute %s for port %0d output %0d class %0d: %0d, want %0d",
               slot_now, body.ctr == CCTR_GRANT ? "granted" : "parked", p, d, c, body.val,
               CTR_W'(want));
      end
      abs_checked++;
    end

    if (rnd(1000) < crd_drop_pct * 10) return;
    if (body.ctr == CCTR_GRANT) begin
      delta = body.abs ? body.val - grant_copy[p][d][c] : body.val;
      if (delta >= CTR_W'(1 << (CTR_W - 1))) $fatal(1, "granted count went back at port %0d", p);
      grant_copy[p][d][c] += delta;
      take_grant(p, d, c, delta);
    end else begin
      delta = body.abs ? body.val - park_copy[p][d] : body.val;
      if (delta >= CTR_W'(1 << (CTR_W - 1))) $fatal(1, "parked count went back at port %0d", p);
      if (delta != 0) hold_since[p][d] = slot_now;
      park_copy[p][d] += delta;
    end
  endfunction

  // Make a cell at a port
  function automatic void new_cell(input int unsigned p, input int unsigned d,
                                   input int unsigned c);
    cells_made++;
    if (wait_cells[p][d][c] == 0 && holding(p, d) > 0) begin
      iuse_ctr[p][d]++;
      idle_cells[p][d][c]++;
    end else begin
      wait_cells[p][d][c]++;
      req_ctr[p][d][c]++;
    end
  endfunction

  // Port behaviour of one slot
  function automatic void port_slot(input int unsigned p);
    // launch one credited cell
    for (int step = 0; step < num_outs * num_cls; step++) begin
      int unsigned x;
      x = (launch_ptr[p] + step) % (N * NUM_CLS);
      if (ready_cells[p][x/NUM_CLS][x%NUM_CLS] + idle_cells[p][x/NUM_CLS][x%NUM_CLS] != 0) begin
        if (idle_cells[p][x/NUM_CLS][x%NUM_CLS] != 0) idle_cells[p][x/NUM_CLS][x%NUM_CLS]--;
        else ready_cells[p][x/NUM_CLS][x%NUM_CLS]--;
        flight_arrive.push_back(slot_now + CellLat);
        flight_out.push_back(x / NUM_CLS);
        launch_ptr[p] = (x + 1) % (N * NUM_CLS);
        break;
      end
    end

    // give back a held credit now and then, and request it again
    if (ret_pct != 0 && rnd(1000) < ret_pct) begin
      int unsigned d;
      int unsigned c;
      d = rnd(N);
      c = rnd(NUM_CLS);
      if (ready_cells[p][d][c] != 0) begin
        ready_cells[p][d][c]--;
        wait_cells[p][d][c]++;
        ret_ctr[p][d][c]++;
        req_ctr[p][d][c]++;
        model_out[d]--;
      end
    end

    // return idle credits of starved outputs
    for (int d = 0; d < num_outs; d++) begin
      if (holding(p, d) > 0 && starved_seen[p][d] && slot_now - hold_since[p][d] > 40) begin
        iret_ctr[p][d]++;
        model_out[d]--;
      end
    end
  endfunction

  // Drive one slot: request lanes, OM status and the port models
  task automatic run_slot();
    int unsigned im;
    req_body_t   bodies  [N];
    int unsigned err_bits[N];

    do begin
      @(posedge clk);
      #1;
    end while (tb.ph !== 1'b0);
    slot_now = slot_abs;
    if (slot_now % 1024 != tb.slot) $fatal(1, "testbench slot count lost step");

    // traffic
    if (traffic_on) begin
      for (int p = 0; p < num_ports; p++) begin
        if (rnd(1000) < load_pct) begin
          new_cell(p, rnd(N), rnd(NUM_CLS));
        end
      end
    end
    if (flow_cells != 0) begin
      new_cell(flow_src, flow_out, flow_cls);
      flow_cells--;
    end
    for (int p = 0; p < num_ports; p++) port_slot(p);

    // requests of the ports of IM (J - slot) mod k, spread over the lanes
    im = (JIdx + LANE_LAT + K - (slot_now % K)) % K;
    for (int s = 0; s < num_outs; s++) begin
      int unsigned r;
      r = (s + slot_now / 3) % N;
      bodies[r] = port_message(im * N + s);
      err_bits[r] = 0;
      if (req_err_pct != 0 && bodies[r].vld && rnd(100) < req_err_pct) begin
        err_bits[r] = 1 + rnd(2);
        err_sent++;
      end
    end
    for (int r = 0; r < num_outs; r++) req_body[r] = bodies[r];
    #1;
    for (int r = 0; r < num_outs; r++) begin
      req_msg_t cw;
      cw = req_cw[r];
      if (err_bits[r] >= 1) cw[3] ^= 1'b1;
      if (err_bits[r] >= 2) cw[20] ^= 1'b1;
      req[r] = cw;
    end

    // cells leave the output queues
    while (flight_arrive.size() != 0 && flight_arrive[0] <= slot_now) begin
      void'(flight_arrive.pop_front());
      out_queue[flight_out.pop_front()]++;
    end
    for (int d = 0; d < num_outs; d++) begin
      status[d] = '0;
      status[d].stop = stop_out[d];
      if (out_queue[d] != 0) begin
        out_queue[d]--;
        status[d].freed = 4'd1;
        model_out[d]--;
        freed_total[d]++;
        cells_freed++;
      end
    end

    // credit messages of this slot, read in phase 1
    @(negedge clk);
    @(negedge clk);
    for (int s = 0; s < num_outs; s++) port_credit(s);
  endtask

  // Watch credits issued at the end of each slot, mid-cycle so that nothing moves
  always @(negedge clk) begin
    if (rst_n && armed && tb.ph) begin
      for (int d = 0; d < num_outs; d++) begin
        int unsigned src;
        if (u_dut.grant_vld[d] || u_dut.park_vld[d]) begin
          if (model_out[d] >= int'(u_dut.cap)) begin
            $fatal(1, "output %0d issued with %0d outstanding, cap %0d", d, model_out[d],
                   u_dut.cap);
          end
          if (status[d].stop) $fatal(1, "output %0d issued while stopped", d);
          model_out[d]++;
        end
        if (u_dut.grant_vld[d]) begin
          src = u_dut.grant_src[d];
          issued_grant[src][d][u_dut.grant_cls[d]]++;
          last_evt_slot[src][d*NUM_CLS+u_dut.grant_cls[d]] = slot_abs;
          grants_seen++;
          if (d == policy_log_out) begin
            policy_cls.push_back(u_dut.grant_cls[d]);
            policy_src.push_back(src);
          end
        end
        if (u_dut.park_vld[d]) begin
          int unsigned holders;
          src = u_dut.park_src[d];
          if (CTR_W'(issued_park[src][d] - iuse_ctr[src][d] - iret_ctr[src][d]) != 0) begin
            $fatal(1, "idle credit for output %0d parked at port %0d, which holds one", d, src);
          end
          issued_park[src][d]++;
          last_evt_slot[src][N*NUM_CLS+d] = slot_abs;
          parks_seen++;
          holders = 0;
          for (int p = 0; p < num_ports; p++) begin
            holders += int'(CTR_W'(issued_park[p][d] - iuse_ctr[p][d] - iret_ctr[p][d]) != 0);
          end
          if (holders > idle_cap()) begin
            $fatal(1, "output %0d has %0d idle credits parked, limit %0d", d, holders, idle_cap());
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && armed && tb.ph) slot_abs <= slot_abs + 1;
  end

  // Count plane errors reported
  always @(negedge clk) begin
    if (rst_n && armed) err_seen += plane_err;
  end

  function automatic int unsigned idle_cap();
    int unsigned cap;
    cap = u_dut.cap;
    return (cfg.idle_limit < cap / 2) ? cfg.idle_limit : cap / 2;
  endfunction

  task automatic do_reset();
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    armed = 1'b1;
    req = '0;
    status = '0;
    for (int d = 0; d < num_outs; d++) status[d].stop = stop_out[d];
    repeat (3) @(posedge clk);
    model_reset();
    slot_abs = 0;
    policy_cls.delete();
    policy_src.delete();
    @(negedge clk);
    rst_n = 1'b1;
    // wait for the tables to clear
    repeat (5 * N * K + 8) @(posedge clk);
  endtask

  task automatic run_slots(input int unsigned count);
    repeat (count) run_slot();
  endtask

  function automatic int unsigned cells_waiting();
    int unsigned total;
    total = flight_arrive.size();
    for (int p = 0; p < num_ports; p++)
    for (int d = 0; d < num_outs; d++)
    for (int c = 0; c < num_cls; c++)
    total += wait_cells[p][d][c] + ready_cells[p][d][c] + idle_cells[p][d][c];
    for (int d = 0; d < num_outs; d++) total += out_queue[d];
    return total;
  endfunction

  // Let traffic finish, then check every copy and count
  task automatic settle(input string name, input int unsigned slots);
    traffic_on = 1'b0;
    req_err_pct = 0;
    crd_drop_pct = 0;
    ret_pct = 0;
    stop_out = '0;
    run_slots(slots);
    if (cells_waiting() != 0) $fatal(1, "%s: %0d cells still waiting", name, cells_waiting());
    for (int p = 0; p < num_ports; p++)
      for (int d = 0; d < num_outs; d++)
        for (int c = 0; c < num_cls; c++) begin
          if (grant_copy[p][d][c] != CTR_W'(issued_grant[p][d][c])) begin
            $fatal(1, "%s: port %0d output %0d class %0d holds %0d granted, %0d issued", name, p,
                   d, c, grant_copy[p][d][c], CTR_W'(issued_grant[p][d][c]));
          end
        end
    for (int d = 0; d < num_outs; d++) begin
      int unsigned holders;
      holders = 0;
      for (int p = 0; p < num_ports; p++) begin
        if (park_copy[p][d] != CTR_W'(issued_park[p][d])) begin
          $fatal(1, "%s: port %0d output %0d holds %0d parked, %0d issued", name, p, d,
                 park_copy[p][d], CTR_W'(issued_park[p][d]));
        end
        holders += holding(p, d);
      end
      if (model_out[d] != int'(holders) || int'(u_dut.outstanding[d]) != model_out[d]) begin
        $fatal(1, "%s: output %0d outstanding %0d, model %0d, idle credits held %0d", name, d,
               u_dut.outstanding[d], model_out[d], holders);
      end
    end
    $display("tb_credit_sched: %s settled, %0d cells, %0d grants, %0d parks, %0d absolutes checked",
             name, cells_made, grants_seen, parks_seen, abs_checked);
  endtask

  // Predicted grant order for the class policy check
  function automatic void check_policy(input int unsigned count, input logic [2:0][7:0] weight,
                                       input int unsigned srcs[NUM_CLS][$]);
    int unsigned ptr[NUM_CLS];
    int unsigned wrr_cls;
    int unsigned wrr_used;
    int unsigned w;
    foreach (ptr[c]) ptr[c] = 0;
    wrr_cls  = 1;
    wrr_used = 0;
    for (int g = 0; g < count; g++) begin
      int unsigned cls;
      int unsigned src;
      w = (weight[wrr_cls-1] == 0) ? 1 : weight[wrr_cls-1];
      if (srcs[0].size() != 0) begin
        cls = 0;
      end else if (srcs[wrr_cls].size() != 0 && wrr_used < w) begin
        cls = wrr_cls;
        wrr_used++;
      end else begin
        cls = wrr_cls;
        for (int step = 1; step <= 3; step++) begin
          int unsigned cand;
          cand = (wrr_cls - 1 + step) % 3 + 1;
          if (srcs[cand].size() != 0) begin
            cls = cand;
            break;
          end
        end
        wrr_cls  = cls;
        wrr_used = 1;
      end
      // lowest source at or above the pointer, else the lowest
      src = P;
      foreach (srcs[cls][x]) if (srcs[cls][x] >= ptr[cls] && srcs[cls][x] < src) src = srcs[cls][x];
      if (src == P) foreach (srcs[cls][x]) if (srcs[cls][x] < src) src = srcs[cls][x];
      ptr[cls] = (src + 1) % P;
      if (policy_cls[g] != CLS_W'(cls) || policy_src[g] != src) begin
        $fatal(1, "grant %0d: class %0d source %0d, want class %0d source %0d", g, policy_cls[g],
               policy_src[g], cls, src);
      end
    end
  endfunction

  // A cell takes an idle credit, then its port drops it and returns the
  // credit through the returned counter of its class
  task automatic drop_idle_cell(input int unsigned d, input int unsigned c);
    int unsigned p;
    int unsigned errs_before;
    p = P;
    for (int q = num_ports - 1; q >= 0; q--) if (holding(q, d) != 0) p = q;
    if (p == P) $fatal(1, "idle drop: no port holds an idle credit for output %0d", d);
    errs_before = err_seen;
    iuse_ctr[p][d]++;
    run_slots(40);
    ret_ctr[p][d][c]++;
    model_out[d]--;
    $display("tb_credit_sched: port %0d drops an idle-credited cell for output %0d class %0d", p,
             d, c);
    settle("idle-credited drop", 400);
    if (err_seen != errs_before) begin
      $fatal(1, "idle drop: %0d plane errors for a legal return", err_seen - errs_before);
    end
  endtask

  // A return above the output's outstanding count is discarded and counted
  task automatic over_return(input int unsigned d, input int unsigned c);
    int unsigned p;
    int unsigned errs_before;
    int unsigned out_before;
    p = P;
    for (int q = num_ports - 1; q >= 0; q--) begin
      if (iuse_ctr[q][d] == '0 && issued_grant[q][d][c] == 0) p = q;
    end
    if (p == P) $fatal(1, "over-return: no port without grants and idle uses");
    errs_before = err_seen;
    out_before  = u_dut.outstanding[d];
    ret_ctr[p][d][c] += CTR_W'(out_before + 1);
    run_slots(40);
    if (err_seen == errs_before) $fatal(1, "over-return: not counted as a plane error");
    if (u_dut.outstanding[d] != out_before) begin
      $fatal(1, "over-return: outstanding %0d, was %0d", u_dut.outstanding[d], out_before);
    end
    $display("tb_credit_sched: over-return from port %0d discarded, %0d plane errors", p,
             err_seen - errs_before);

    // The port keeps resending the bad counter, so start afresh
    do_reset();
    err_sent += err_seen - errs_before;
  endtask

  // A cell takes an idle credit and is dropped in the same slot, and the
  // port sends the returned change ahead of the idle use
  task automatic return_race(input int unsigned d, input int unsigned c);
    int unsigned p;
    int unsigned errs_before;
    p = P;
    for (int q = num_ports - 1; q >= 0; q--) if (holding(q, d) != 0) p = q;
    if (p == P) $fatal(1, "return race: no port holds an idle credit for output %0d", d);
    errs_before = err_seen;
    iuse_ctr[p][d]++;
    ret_ctr[p][d][c]++;
    model_out[d]--;
    rr_ptr[p] = 0;
    $display("tb_credit_sched: port %0d returns an idle-credited cell for output %0d ahead of its idle use",
             p, d);
    settle("return race", 400);
    if (err_seen != errs_before) begin
      $fatal(1, "return race: %0d plane errors for a legal return", err_seen - errs_before);
    end
  endtask

  // One flow passes 4,096 granted credits, then its last credited cell is
  // dropped and its credit returned with no grant to follow
  task automatic bound_wrap(input int unsigned p, input int unsigned d, input int unsigned c);
    int unsigned errs_before;
    int unsigned waited;
    flow_src   = p;
    flow_out   = d;
    flow_cls   = c;
    flow_cells = 4095;
    run_slots(4200);
    settle("4,095-cell flow", 300);
    new_cell(p, d, c);
    waited = 0;
    while (ready_cells[p][d][c] == 0) begin
      run_slot();
      waited++;
      if (waited > 200) $fatal(1, "bound wrap: the last cell got no credit");
    end
    if (issued_grant[p][d][c] != 4096) begin
      $fatal(1, "bound wrap: %0d credits issued, want 4096", issued_grant[p][d][c]);
    end
    errs_before = err_seen;
    ready_cells[p][d][c]--;
    ret_ctr[p][d][c]++;
    model_out[d]--;
    $display("tb_credit_sched: port %0d returns credit 4,096 of output %0d class %0d", p, d, c);
    settle("bound wrap", 400);
    if (err_seen != errs_before) begin
      $fatal(1, "bound wrap: %0d plane errors for a legal return", err_seen - errs_before);
    end
  endtask

  int unsigned srcs[NUM_CLS][$];
  int unsigned first_class0;

  initial begin
    $display("tb_credit_sched: start");
    cfg = '0;
    cfg.fabric_en = 1'b1;
    cfg.credit_cap = 8'd128;
    cfg.idle_limit = 7'd64;
    cfg.resync_interval = 8'd4;
    cfg.credit_weight = {8'd1, 8'd1, 8'd1};
    cfg.port_en_in = '1;
    cfg.port_en_out = '1;
    {load_pct, req_err_pct, crd_drop_pct, ret_pct} = '0;
    {err_sent, err_seen, grants_seen, parks_seen, abs_checked} = '0;
    traffic_on = 1'b0;
    flow_cells = 0;
    stop_out = '0;
    policy_log_out = N;
    do_reset();

    // Idle credits park at every source up to half the cap
    run_slots(1200);
    for (int d = 0; d < num_outs; d++) begin
      int unsigned holders;
      holders = 0;
      for (int p = 0; p < num_ports; p++) holders += int'(issued_park[p][d] != 0);
      if (holders != idle_cap())
        $fatal(1, "output %0d parked %0d idle credits, want %0d", d, holders, idle_cap());
    end
    settle("idle parking", 400);

    // An idle-credited cell dropped at its port returns the credit on its class
    drop_idle_cell(1, 2);
    return_race(4, 1);
    over_return(5, 3);

    // Returned bound across the 12-bit wrap, without idle credits
    cfg.idle_limit = 7'd0;
    do_reset();
    bound_wrap(9, 6, 1);
    cfg.idle_limit = 7'd64;

    // Idle limit below half the cap
    cfg.idle_limit = 7'd5;
    do_reset();
    run_slots(300);
    for (int d = 0; d < num_outs; d++) begin
      int unsigned holders;
      holders = 0;
      for (int p = 0; p < num_ports; p++) holders += holding(p, d);
      if (holders != 5) $fatal(1, "output %0d holds %0d idle credits, want 5", d, holders);
    end
    settle("idle limit", 200);

    // Class policy, weights and round-robin over sources
    cfg.idle_limit = 7'd64;
    cfg.credit_weight = {8'd3, 8'd2, 8'd1};
    stop_out = '1;
    do_reset();
    srcs[1] = '{3, 12};
    srcs[2] = '{5, 20, 33};
    srcs[3] = '{7};
    for (int c = 1; c < num_cls; c++) begin
      foreach (srcs[c][x]) repeat (60) new_cell(srcs[c][x], 0, c);
    end
    run_slots(100);
    policy_log_out = 0;
    stop_out[0] = 1'b0;
    run_slots(80);
    check_policy(70, cfg.credit_weight, srcs);
    $display("tb_credit_sched: weighted classes and source round-robin match for 70 grants");

    // Strict class 0 takes over while it has requests
    policy_cls.delete();
    policy_src.delete();
    repeat (24) new_cell(40, 0, 0);
    run_slots(60);
    first_class0 = 0;
    while (first_class0 < policy_cls.size() && policy_cls[first_class0] != 0) first_class0++;
    for (int g = 0; g < 24; g++) begin
      if (policy_cls[first_class0+g] != 0 || policy_src[first_class0+g] != 40) begin
        $fatal(1, "class 0 grant %0d went to class %0d source %0d", g, policy_cls[first_class0+g],
               policy_src[first_class0+g]);
      end
    end
    $display("tb_credit_sched: class 0 served strictly for 24 grants");
    policy_log_out = N;
    settle("class policy", 1200);

    // Stopped output issues nothing
    cfg.credit_weight = {8'd1, 8'd1, 8'd1};
    stop_out = 8'b0000_0100;
    traffic_on = 1'b1;
    load_pct = 60;
    run_slots(300);
    for (int p = 0; p < num_ports; p++)
    for (int d = 0; d < num_outs; d++)
    for (int c = 0; c < num_cls; c++) begin
      if (d == 2 && issued_grant[p][d][c] != 0) begin
        $fatal(1, "stopped output 2 granted credits");
      end
    end
    settle("stop", 2000);

    // D8: cap of 32, a source without an idle credit still moves
    cfg.credit_cap = 8'd32;
    do_reset();
    run_slots(400);
    flow_src = 60;
    flow_out = 3;
    flow_cls = 2;
    if (holding(flow_src, flow_out) != 0) $fatal(1, "flow source already holds an idle credit");
    flow_cells = 100;
    run_slots(500);
    if (wait_cells[60][3][2] + ready_cells[60][3][2] + idle_cells[60][3][2] > 8) begin
      $fatal(1, "flow from a source without an idle credit is stuck, %0d waiting",
             wait_cells[60][3][2]);
    end
    settle("cap 32 flow", 1500);

    // Random traffic with lost messages, returns, stops and cap changes
    cfg.credit_cap = 8'd128;
    cfg.credit_weight = {8'd2, 8'd5, 8'd1};
    cfg.resync_interval = 8'd3;
    do_reset();
    traffic_on = 1'b1;
    load_pct = 110;
    req_err_pct = 2;
    crd_drop_pct = 1;
    ret_pct = 2;
    for (int phase = 0; phase < 8; phase++) begin
      run_slots(500);
      case (phase)
        1: cfg.credit_cap = 8'd32;
        3: cfg.credit_cap = 8'd100;
        4: stop_out = 8'b1001_0000;
        5: stop_out = '0;
        6: cfg.credit_cap = 8'd8;
        default: ;
      endcase
      $display("tb_credit_sched: random phase %0d, cap %0d, %0d cells made, %0d freed, %0d grants",
               phase, cfg.credit_cap, cells_made, cells_freed, grants_seen);
    end
    cfg.credit_cap = 8'd128;
    settle("random traffic", 4000);
    repeat (4) @(posedge clk);
    if (err_seen != err_sent)
      $fatal(1, "plane errors counted %0d, injected %0d", err_seen, err_sent);
    $display("tb_credit_sched: %0d corrupted request messages counted", err_seen);

    if (arb_checks < 1000 || arb_wraps < 100) begin
      $fatal(1, "arbiter check: %0d cycles and %0d wraps, too few", arb_checks, arb_wraps);
    end
    $display("tb_credit_sched: arbiter agreed with the reference scan in %0d checks, %0d wraps", arb_checks,
             arb_wraps);

    $display("PASS tb_credit_sched: %0d grants, %0d parks, %0d absolutes checked", grants_seen,
             parks_seen, abs_checked);
    $finish;
  end

endmodule
