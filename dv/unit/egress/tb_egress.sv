// Egress port testbench

module tb_egress;
  import msf_pkg::*;

  localparam cfg_t CFG = CFG_64;
  localparam int unsigned PortIdx = 13;
  localparam int unsigned NumPorts = CFG.n * CFG.k;
  localparam int unsigned FifoDepth = CFG.eg_fifo_cells;
  localparam int unsigned ReadLat = 3;
  localparam int unsigned MaxInFlight = 3;

  typedef struct packed {
    route_t                 route;
    meta_t                  meta;
    logic [BEAT_DATA_W-1:0] first;
    logic [BEAT_DATA_W-1:0] second;
    logic [1:0]             data_flips;   // bit errors in one word of the first beat
    logic                   route_a_bad;  // two flips in routing copy A
    logic                   route_b_bad;
    logic                   meta_flip;    // one flip in the metadata code
  } stim_t;

  typedef struct packed {
    logic [BEAT_DATA_W-1:0] data;
    logic [M_TUSER_W-1:0]   user;
    logic                   last;
    logic                   data_bad;  // uncorrectable data, contents not checked
  } beat_exp_t;

  logic                     clk;
  logic                     rst_n;
  logic                     port_en;
  link_t                    om;
  logic                     rdy;
  logic                     tvalid;
  logic                     tready;
  logic   [BEAT_DATA_W-1:0] tdata;
  logic   [  M_TUSER_W-1:0] tuser;
  logic                     tlast;
  eg_ev_t                   ev;
  eg_pace_t                 pace;

  msf_egress #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_idx_i     (PORT_W'(PortIdx)),
      .port_en_i      (port_en),
      .om_i           (om),
      .rdy_o          (rdy),
      .pace_o         (pace),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .ev_o           (ev)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Deterministic random numbers
  logic [63:0] rng_state = 64'h0123_4567_89AB_CDEF;

  function automatic logic [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic logic [BEAT_DATA_W-1:0] rnd_beat();
    logic [BEAT_DATA_W-1:0] value;
    for (int w = 0; w < BEAT_DATA_W / 32; w++) value[w*32+:32] = rnd();
    return value;
  endfunction

  // Independent model of the sequence check
  logic      [SEQ_W-1:0] model_exp  [NumPorts] [NUM_CLS];
  beat_exp_t             exp_q      [       $];
  int                    exp_tx;
  int                    exp_gap;
  int                    exp_repeat;
  int                    exp_err;
  int                    exp_hdr;
  int                    got_tx;
  int                    got_gap;
  int                    got_repeat;
  int                    got_err;
  int                    got_hdr;
  int                    model_held;
  int                    beats_seen;
  int                    model_kind;  // last cell: 0 delivered, 1 repeated or old, 2 header drop

  function automatic void model_reset();
    foreach (model_exp[s, c]) model_exp[s][c] = '0;
    exp_q.delete();
    model_held = 0;
  endfunction

  function automatic void model_cell(input stim_t stim);
    logic                 route_bad;
    logic [    SEQ_W-1:0] ahead;
    logic [M_TUSER_W-1:0] user;
    route_bad = (stim.route_a_bad && stim.route_b_bad) || stim.route.vd || stim.route.drp
             || 32'(stim.route.dst) != PortIdx || 32'(stim.route.src) >= NumPorts;
    model_kind = 2;
    if (route_bad) begin
      exp_hdr++;
      model_held--;
      return;
    end
    model_kind = 1;
    ahead = stim.meta.seq - model_exp[stim.route.src][stim.route.cls];
    if (ahead >= 16'h8000) begin
      exp_repeat++;
      model_held--;
      return;
    end
    model_kind = 0;
    if (ahead != 0) exp_gap++;
    model_exp[stim.route.src][stim.route.cls] = stim.meta.seq + 1'b1;
    user = '0;
    user[5:0] = stim.route.src;
    user[7:6] = stim.route.cls;
    user[8] = stim.meta.err || stim.data_flips == 2'd2;
    user[9] = ahead != 0;
    exp_tx++;
    if (user[8]) exp_err++;
    exp_q.push_back('{data: stim.first, user: user, last: 1'b0,
                    data_bad: stim.data_flips == 2'd2});
    exp_q.push_back('{data: stim.second, user: user, last: 1'b1, data_bad: 1'b0});
  endfunction

  // Encode a stimulus stim onto the link
  route_t enc_route;
  meta_t enc_meta;
  hdr_t enc_hdr;
  logic [BEAT_DATA_W-1:0] enc_first;
  logic [BEAT_DATA_W-1:0] enc_second;
  beat_t enc_beat_first;
  beat_t enc_beat_second;

  msf_hdr_enc u_hdr_enc (
      .route_i(enc_route),
      .meta_i (enc_meta),
      .hdr_o  (enc_hdr)
  );

  msf_beat_enc u_enc_first (
      .data_i(enc_first),
      .beat_o(enc_beat_first)
  );

  msf_beat_enc u_enc_second (
      .data_i(enc_second),
      .beat_o(enc_beat_second)
  );

  // Stimulus queue and OM-like read pipeline
  stim_t stim_q[$];
  stim_t flight_q[$];
  int    flight_due[$];
  int    slot_count;
  logic  driving;
  int    tready_pct;
  int    port_en_pct;
  int    om_kind;
  int    om_src;

  // Build the two beats of a stimulus stim
  task automatic encode_cell(input stim_t stim, output link_t first, output link_t second);
    hdr_t  hdr;
    beat_t first_beat;
    int    word;
    int    bit_a;
    enc_route  = stim.route;
    enc_meta   = stim.meta;
    enc_first  = stim.first;
    enc_second = stim.second;
    #1;
    hdr = enc_hdr;
    first_beat = enc_beat_first;
    word = int'(rnd() % WORDS_PER_BEAT);
    bit_a = int'(rnd() % (WORD_CW_W - 1));
    if (stim.data_flips >= 2'd1) first_beat[word][bit_a] ^= 1'b1;
    if (stim.data_flips >= 2'd2) first_beat[word][bit_a+1] ^= 1'b1;
    if (stim.route_a_bad) begin
      hdr.ra[3] ^= 1'b1;
      hdr.ra[9] ^= 1'b1;
    end
    if (stim.route_b_bad) begin
      hdr.rb[0] ^= 1'b1;
      hdr.rb[12] ^= 1'b1;
    end
    if (stim.meta_flip) hdr.mt[5] ^= 1'b1;
    first = '0;
    first.vld = 1'b1;
    first.sop = 1'b1;
    first.hdr = hdr;
    first.beat = first_beat;
    second = '0;
    second.vld = 1'b1;
    second.beat = enc_beat_second;
  endtask

  // Issue reads while ready, deliver each ReadLat slots later
  initial begin
    stim_t stim;
    link_t first;
    link_t second;
    logic  due;
    om = '0;
    slot_count = 0;
    @(posedge clk);
    #1;
    forever begin
      due = 1'b0;
      if (!rst_n) begin
        flight_q.delete();
        flight_due.delete();
      end else begin
        slot_count++;
        if (driving && rdy && flight_q.size() < MaxInFlight && stim_q.size() != 0) begin
          flight_q.push_back(stim_q.pop_front());
          flight_due.push_back(slot_count + ReadLat);
        end
        if (flight_q.size() != 0 && flight_due[0] <= slot_count) begin
          stim = flight_q.pop_front();
          void'(flight_due.pop_front());
          encode_cell(stim, first, second);
          model_cell(stim);
          om_kind = model_kind;
          om_src = int'(stim.route.src);
          due = 1'b1;
        end
      end
      om = due ? first : '0;
      @(posedge clk);
      #1;
      om = due ? second : '0;
      @(posedge clk);
      #1;
    end
  end

  // Count cells held by the port as the design sees them
  always @(posedge clk) begin
    if (rst_n && om.vld && om.sop) model_held++;
  end

  // Random backpressure and port enable
  always @(posedge clk) begin
    tready  <= (rnd() % 100) < tready_pct;
    port_en <= (rnd() % 100) < port_en_pct;
  end

  // Check every beat taken against the model
  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      beat_exp_t want;
      if (exp_q.size() == 0) $fatal(1, "unexpected beat, tuser %h", tuser);
      want = exp_q.pop_front();
      if ((tdata !== want.data && !want.data_bad) || tuser !== want.user || tlast !== want.last) begin
        $fatal(1, "beat mismatch: tuser %h want %h, tlast %b want %b, data ok %b", tuser,
               want.user, tlast, want.last, tdata === want.data);
      end
      beats_seen++;
      if (tlast) model_held--;
    end
  end

  // Count events
  always @(posedge clk) begin
    if (rst_n) begin
      got_tx += int'(ev.tx_cell);
      got_gap += int'(ev.seq_gap);
      got_repeat += int'(ev.seq_repeat);
      got_err += int'(ev.err_marked);
      got_hdr += int'(ev.hdr_drop);
    end
  end

  // Check the pace report against the cells the port holds
  // The count follows the cells at the port: each first beat adds one, and a
  // drop or a last beat taken removes one. The report lags it by a cycle.
  int  port_held;
  int  pace_max;
  int  pace_drains;
  logic drain_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_held <= 0;
      drain_due <= 1'b0;
    end else begin
      if (32'(pace.level) != port_held || pace.drain !== drain_due) begin
        $fatal(1, "pace level %0d drain %0b, expected %0d and %0b", pace.level, pace.drain,
               port_held, drain_due);
      end
      if (int'(pace.level) > pace_max) pace_max = int'(pace.level);
      pace_drains += int'(pace.drain);
      port_held <= port_held + int'(om.vld && om.sop) - int'(tvalid && tready && tlast)
          - int'(ev.hdr_drop) - int'(ev.seq_repeat);
      drain_due <= tvalid && tready && tlast;
    end
  end

  // Check the take report against the first beats sent
  // A cell whose routing fields the model finds good is reported with its
  // source one cycle after its first beat, whatever its sequence number.
  logic take_due;
  int   take_src_due;
  int   take_kind_due;
  int   takes_delivered;
  int   takes_repeated;
  int   hdr_unreported;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_due <= 1'b0;
    end else begin
      if (pace.take !== take_due || (take_due && 32'(pace.src) != take_src_due)) begin
        $fatal(1, "take report %0b source %0d, expected %0b source %0d", pace.take, pace.src,
               take_due, take_src_due);
      end
      if (take_due) begin
        if (take_kind_due == 0) takes_delivered++;
        else takes_repeated++;
      end
      take_due <= om.vld && om.sop && om_kind != 2;
      take_src_due <= om_src;
      take_kind_due <= om_kind;
      if (om.vld && om.sop && om_kind == 2) hdr_unreported++;
    end
  end

  // Check the ready contract against the model occupancy
  always @(negedge clk) begin
    if (rst_n && driving) begin
      if (rdy && model_held + 4 > FifoDepth) begin
        $fatal(1, "rdy high with %0d cells held", model_held);
      end
    end
  end

  function automatic stim_t make_cell(input int src, input int cls, input int seq);
    stim_t stim;
    stim = '0;
    stim.route.dst = PORT_W'(PortIdx);
    stim.route.src = PORT_W'(src);
    stim.route.cls = CLS_W'(cls);
    stim.meta.seq = SEQ_W'(seq);
    stim.first = rnd_beat();
    stim.second = rnd_beat();
    return stim;
  endfunction

  task automatic drain(input string name);
    int guard;
    guard = 0;
    while ((stim_q.size() != 0 || flight_q.size() != 0 || exp_q.size() != 0) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    repeat (20) @(posedge clk);
    if (exp_q.size() != 0) $fatal(1, "%s: %0d beats never delivered", name, exp_q.size());
    if (got_tx != exp_tx || got_gap != exp_gap || got_repeat != exp_repeat
        || got_err != exp_err || got_hdr != exp_hdr) begin
      $fatal(1, "%s: events tx %0d/%0d gap %0d/%0d repeat %0d/%0d err %0d/%0d hdr %0d/%0d", name,
             got_tx, exp_tx, got_gap, exp_gap, got_repeat, exp_repeat, got_err, exp_err, got_hdr,
             exp_hdr);
    end
    $display(
        "tb_egress: %s done, %0d cells delivered, %0d gaps, %0d repeats, %0d marked, %0d header drops",
        name, exp_tx, exp_gap, exp_repeat, exp_err, exp_hdr);
  endtask

  task automatic do_reset();
    rst_n = 1'b1;
    #1;
    rst_n   = 1'b0;
    driving = 1'b0;
    repeat (3) @(posedge clk);
    stim_q.delete();
    model_reset();
    rst_n <= 1'b1;
    // Nothing may be accepted or offered in the first cycle after reset
    @(posedge clk);
    #1;
    if (rdy !== 1'b0 || tvalid !== 1'b0) $fatal(1, "ready or valid in the first cycle after reset");
    wait (rdy === 1'b1);
    driving = 1'b1;
  endtask

  stim_t stim;
  int    seq_next[NumPorts][NUM_CLS];
  int    src;
  int    cls;

  initial begin
    $display("tb_egress: start");
    rst_n = 1'b1;
    tready_pct = 100;
    port_en_pct = 100;
    driving = 1'b0;
    model_reset();
    {exp_tx, exp_gap, exp_repeat, exp_err, exp_hdr} = '0;
    {got_tx, got_gap, got_repeat, got_err, got_hdr} = '0;
    beats_seen = 0;
    {pace_max, pace_drains} = '0;
    {takes_delivered, takes_repeated, hdr_unreported} = '0;
    do_reset();

    // In-order flows
    for (int n = 0; n < 40; n++) begin
      stim_q.push_back(make_cell(n % 5, n % 4, n / 20));
    end
    drain("in order");

    // Gap, repeat, old and the half-space boundary
    stim_q.push_back(make_cell(7, 1, 0));
    stim_q.push_back(make_cell(7, 1, 3));  // gap of two
    stim_q.push_back(make_cell(7, 1, 3));  // repeat
    stim_q.push_back(make_cell(7, 1, 2));  // old
    stim_q.push_back(make_cell(7, 1, 4));
    stim_q.push_back(make_cell(7, 1, 5 + 16'h7FFF));  // farthest ahead, a gap
    stim_q.push_back(make_cell(7, 1, 5 + 16'h7FFF + 1 + 16'h8000));  // exactly half behind, old
    stim_q.push_back(make_cell(7, 1, 5 + 16'h7FFF + 1));
    stim_q.push_back(make_cell(7, 2, 0));  // other class unaffected
    drain("gap and repeat");

    // Wrap of the 16-bit space
    stim_q.push_back(make_cell(9, 3, 16'h7000));
    stim_q.push_back(make_cell(9, 3, 16'hE000));
    for (int n = 16'hFFF0; n < 32'h10010; n++) begin
      stim_q.push_back(make_cell(9, 3, n));
      if (n == 16'hFFFE) stim_q.push_back(make_cell(9, 3, 16'hFFF5));
    end
    stim_q.push_back(make_cell(9, 3, 16'hFFFF));
    drain("wrap");

    // Error marks and header errors
    stim = make_cell(20, 0, 0);
    stim.meta.err = 1'b1;
    stim_q.push_back(stim);
    stim = make_cell(20, 0, 1);
    stim.data_flips = 2'd2;
    stim_q.push_back(stim);
    stim = make_cell(20, 0, 2);
    stim.data_flips = 2'd1;
    stim_q.push_back(stim);
    stim = make_cell(20, 0, 3);
    stim.meta_flip = 1'b1;
    stim_q.push_back(stim);
    stim = make_cell(20, 0, 4);
    stim.route_a_bad = 1'b1;
    stim_q.push_back(stim);
    stim = make_cell(20, 0, 5);
    stim.route_a_bad = 1'b1;
    stim.route_b_bad = 1'b1;
    stim_q.push_back(stim);
    stim = make_cell(20, 0, 5);
    stim.route.dst = PORT_W'(PortIdx + 1);
    stim_q.push_back(stim);
    stim = make_cell(20, 0, 5);
    stim.route.vd = 1'b1;
    stim_q.push_back(stim);
    stim_q.push_back(make_cell(20, 0, 5));
    drain("errors");

    // Bit errors in stored beats: two flips in the head cell's second beat
    // mark that beat, one flip in the next cell's first beat is corrected
    tready_pct = 0;
    repeat (2) @(posedge clk);
    for (int n = 6; n < 9; n++) stim_q.push_back(make_cell(20, 0, n));
    wait (u_dut.fifo_count == 3);
    repeat (4) @(posedge clk);
    #1;
    u_dut.u_beat_ram.g_flops.mem[{u_dut.rd_slot_q, 1'b1}][WORD_CW_W+7] ^= 1'b1;
    u_dut.u_beat_ram.g_flops.mem[{u_dut.rd_slot_q, 1'b1}][WORD_CW_W+40] ^= 1'b1;
    u_dut.u_beat_ram.g_flops.mem[{u_dut.rd_slot_q+1'b1, 1'b0}][3*WORD_CW_W+21] ^= 1'b1;
    exp_q[1].user[8]  = 1'b1;
    exp_q[1].data_bad = 1'b1;
    exp_err++;
    tready_pct = 100;
    drain("stored errors");

    // Random traffic with backpressure and port disable
    tready_pct  = 45;
    port_en_pct = 85;
    foreach (seq_next[s, c]) seq_next[s][c] = 0;
    for (int n = 0; n < 4000; n++) begin
      int pick;
      src  = int'(rnd() % 6);
      cls  = int'(rnd() % NUM_CLS);
      pick = int'(rnd() % 100);
      if (pick < 8) begin
        seq_next[src][cls] += 1 + int'(rnd() % 5);
      end else if (pick < 14) begin
        seq_next[src][cls] -= 1 + int'(rnd() % 3);
      end
      stim = make_cell(src, cls, seq_next[src][cls]);
      if (pick >= 97) stim.data_flips = 2'(1 + rnd() % 2);
      if (pick == 96) begin
        stim.route_a_bad = 1'b1;
        stim.route_b_bad = rnd() % 2 == 0;
      end
      seq_next[src][cls]++;
      stim_q.push_back(stim);
    end
    drain("random backpressure");

    // Reset in mid-traffic
    for (int n = 0; n < 200; n++) stim_q.push_back(make_cell(n % 3, 1, n));
    repeat (150) @(posedge clk);
    $display("tb_egress: reset with %0d cells queued or in flight",
             stim_q.size() + exp_q.size() / 2);
    {exp_tx, exp_gap, exp_repeat, exp_err, exp_hdr} = '0;
    do_reset();
    {got_tx, got_gap, got_repeat, got_err, got_hdr} = '0;
    tready_pct = 70;
    for (int n = 0; n < 60; n++) stim_q.push_back(make_cell(n % 3, 1, n / 3));
    drain("after reset");

    if (pace_max + 4 < int'(FifoDepth) || pace_max > int'(FifoDepth) || pace_drains == 0) begin
      $fatal(1, "pace reports reached %0d cells and %0d drains", pace_max, pace_drains);
    end
    $display("tb_egress: pace reports checked, up to %0d cells held, %0d drains", pace_max,
             pace_drains);
    if (takes_delivered == 0 || takes_repeated == 0 || hdr_unreported == 0) begin
      $fatal(1, "take reports: %0d delivered, %0d repeated, %0d header drops", takes_delivered,
             takes_repeated, hdr_unreported);
    end
    $display("tb_egress: take reports checked for %0d delivered and %0d repeated cells, none for %0d header drops",
             takes_delivered, takes_repeated, hdr_unreported);
    $display("PASS tb_egress: %0d beats checked", beats_seen);
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "tb_egress: timeout");
  end

endmodule
