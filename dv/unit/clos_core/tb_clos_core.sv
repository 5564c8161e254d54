// Clos core unit testbench

module clos_core_env
  import msf_pkg::*;
#(
    parameter cfg_t        CFG       = CFG_64,
    parameter int unsigned SEED      = 1,
    parameter int unsigned NUM_SLOTS = 3000,
    // Fault case: 0 none, 1 to 3 one select lookup released late and one
    // lookup count upset in mid-run, each case on other lookups
    parameter int unsigned FAULT     = 0,
    // Cycles by which the faulty lookup and the whole time base tree leave
    // reset after the rest of the core
    parameter int unsigned LATE      = 1,
    parameter int unsigned TREE_LATE = 1
) (
    input  bit start_i,
    output bit quiet_o,
    output bit done_o
);

  localparam int unsigned N = CFG.n;
  localparam int unsigned K = CFG.k;
  localparam int unsigned M = CFG.m;
  localparam int unsigned P = N * K;
  localparam int unsigned CP = M * K;
  localparam int unsigned KM = K * M;
  localparam int unsigned HIST = 8;

  // Time base leaves, as in msf_fabric_cell
  localparam int unsigned TB_FANOUT = 8;
  localparam int unsigned TB_LEAVES = 2 * P + CP + 2 * K + 1;
  localparam int unsigned TB_GROUPS = (TB_LEAVES + TB_FANOUT - 1) / TB_FANOUT;

  // A select pipeline flop or tree register that leaves reset s cycles late
  // is right from cycle s + SETTLE on, and one that takes a wrong value in
  // cycle c is right from cycle c + SETTLE on
  localparam int unsigned SETTLE = 5;
  localparam int unsigned SKEW = LATE > TREE_LATE ? LATE : TREE_LATE;
  localparam int unsigned BOUND = SKEW + SETTLE;
  localparam int unsigned UPSET_CYCLE = 2 * 700 + 1;

  // Cycles in which a select follows the schedule from the start of a slot
  // until its cells, lane words and credit words have left the core
  localparam int unsigned SLOT_SPAN = 9;

  // The core's assertions resume at a frame start, because the visit
  // assertions count the central points of the whole frame
  localparam int unsigned RESUME_LATE = ((BOUND + 1 + 2 * KM - 1) / (2 * KM)) * 2 * KM;
  localparam int unsigned RESUME_UPSET =
      ((UPSET_CYCLE + SETTLE + 1 + 2 * KM - 1) / (2 * KM)) * 2 * KM;

  // Messages held for a whole slot, carried by the first core
  typedef struct packed {
    logic              vld;
    logic [PORT_W-1:0] src;
    logic [PORT_W-1:0] out;
    logic [CTR_W-1:0]  val;
  } held_body_t;

  typedef struct packed {held_body_t b;} req_msg_t;
  typedef struct packed {held_body_t b;} crd_msg_t;

  logic clk;
  logic rst_n;
  tb_t tb;
  link_t [P-1:0] launch;
  link_t [CP-1:0] cp_in;
  link_t [CP-1:0] cp_out;
  link_t [K-1:0][M-1:0] om_in;
  req_msg_t [P-1:0] req;
  req_msg_t [K-1:0][N-1:0] om_req;
  crd_msg_t [K-1:0][N-1:0] om_crd_next;
  crd_msg_t [K-1:0][N-1:0] om_crd;
  crd_msg_t [P-1:0] crd;
  req_word_t [P-1:0] req_word;
  req_word_t [K-1:0][N-1:0] om_req_word;
  crd_word_t [K-1:0][N-1:0] om_crd_word_next;
  crd_word_t [K-1:0][N-1:0] om_crd_word;
  crd_word_t [P-1:0] crd_word;

  tb_t [TB_GROUPS-1:0] tb_group;
  tb_t [TB_LEAVES-1:0] tb_leaf;

  int unsigned slot_num;
  int unsigned cycle_num;
  bit cycle_ph;
  int unsigned leaves_checked;
  // Mismatches inside the bound, by fault (late, upset) and check (selects, leaves)
  int unsigned seen[2][2];
  int unsigned cells_checked;
  int unsigned msgs_checked;
  logic [P-1:0] launch_vld_hist[HIST];
  logic [CP-1:0] cp_vld_hist[HIST];
  logic [P-1:0] req_vld_hist[HIST];
  logic [K-1:0][N-1:0] crd_vld_hist[HIST];
  logic [1:0][P-1:0][15:0] req_tag_hist[HIST];
  logic [1:0][P-1:0][15:0] crd_tag_hist[HIST];
  int unsigned words_checked;

  msf_clos_core #(
      .CFG       (CFG),
      .req_word_t(req_msg_t),
      .crd_word_t(crd_msg_t)
  ) dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tb_o    (tb),
      .launch_i(launch),
      .cp_in_o (cp_in),
      .cp_out_i(cp_out),
      .om_in_o (om_in),
      .req_i   (req),
      .om_req_o(om_req),
      .om_crd_i(om_crd),
      .crd_o   (crd)
  );

  // Second core with the vector plane words on its lanes
  // verilator lint_off PINCONNECTEMPTY
  msf_clos_core #(
      .CFG(CFG)
  ) dut_word (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tb_o    (),
      .launch_i(launch),
      .cp_in_o (),
      .cp_out_i(cp_out),
      .om_in_o (),
      .req_i   (req_word),
      .om_req_o(om_req_word),
      .om_crd_i(om_crd_word),
      .crd_o   (crd_word)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Time base tree and leaves beside the core, wired as in the fabric
  msf_time_tree #(
      .CFG(CFG)
  ) u_tree (
      .clk_i (clk),
      .rst_ni(rst_n),
      .tb_i  (tb),
      .tb_o  (tb_group)
  );

  for (genvar leaf = 0; leaf < TB_LEAVES; leaf++) begin : g_leaf
    msf_time_base u_leaf (
        .clk_i (clk),
        .rst_ni(rst_n),
        .tb_i  (tb_group[leaf/TB_FANOUT]),
        .tb_o  (tb_leaf[leaf])
    );
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Drive the credit lanes one cycle into the slot, as the OM register does
  always @(posedge clk) begin
    om_crd      <= om_crd_next;
    om_crd_word <= om_crd_word_next;
  end

  // Schedule written out from the slot schedule table
  function automatic int unsigned frame(input int unsigned t);
    return (t / K) % M;
  endfunction

  function automatic int unsigned cim_of(input int unsigned i, input int unsigned s,
                                        input int unsigned t);
    return (s + t + (frame(t) ^ i)) % M;
  endfunction

  function automatic int unsigned cim_out(input int unsigned i, input int unsigned t);
    return (i + t) % K;
  endfunction

  function automatic int unsigned com_om(input int unsigned p, input int unsigned t);
    return (p + K - (t % K)) % K;
  endfunction

  // Tag: slot, source and beat in the first data word
  function automatic logic [63:0] tag(input int unsigned t, input int unsigned src,
                                      input int unsigned ph);
    return {16'hC0DE, 16'(t), 16'(src), 16'(ph)};
  endfunction

  // Plane words carrying slot, phase, sender and a random tag in every cycle
  function automatic req_word_t plane_req_word(input int unsigned x, input int unsigned ph,
                                               input int unsigned port, input logic [15:0] rnd);
    req_word_t word;
    word = '0;
    word.b.src = PORT_W'(port);
    word.b.payload[31:0] = {rnd, 5'(ph), 11'(x)};
    word.chk_n = PLANE_CHK_W'(rnd);
    return word;
  endfunction

  function automatic crd_word_t plane_crd_word(input int unsigned x, input int unsigned ph,
                                               input int unsigned om_port, input logic [15:0] rnd);
    crd_word_t word;
    word = '0;
    word.b.dst = PORT_W'(om_port);
    word.b.payload[31:0] = {rnd, 5'(ph), 11'(x)};
    word.chk_n = PLANE_CHK_W'(rnd);
    return word;
  endfunction

  // Drive the next cycle's inputs
  task automatic drive_next();
    begin
      int unsigned x;
      int unsigned ph;
      x  = tb.ph ? slot_num + 1 : slot_num;
      ph = tb.ph ? 0 : 1;
      for (int unsigned port = 0; port < P; port++) begin
        if (ph == 0) launch_vld_hist[x%HIST][port] = $urandom_range(9) != 0;
        launch[port].vld <= launch_vld_hist[x%HIST][port];
        launch[port].sop <= launch_vld_hist[x%HIST][port] && ph == 0;
        launch[port].beat[0] <= WORD_CW_W'(tag(x, port, ph));
      end
      for (int unsigned cp = 0; cp < CP; cp++) begin
        if (ph == 0) cp_vld_hist[x%HIST][cp] = $urandom_range(9) != 0;
        cp_out[cp].vld <= cp_vld_hist[x%HIST][cp];
        cp_out[cp].sop <= cp_vld_hist[x%HIST][cp] && ph == 0;
        cp_out[cp].beat[0] <= WORD_CW_W'(tag(x, cp, ph));
      end
      for (int unsigned port = 0; port < P; port++) begin
        req_tag_hist[x%HIST][ph][port] = 16'($urandom);
        crd_tag_hist[x%HIST][ph][port] = 16'($urandom);
        req_word[port] <= plane_req_word(x, ph, port, req_tag_hist[x%HIST][ph][port]);
        om_crd_word_next[port/N][port%N] <= plane_crd_word(x, ph, port, crd_tag_hist[x%HIST][ph][port]);
      end
      if (ph == 0) begin
        for (int unsigned port = 0; port < P; port++) begin
          req_vld_hist[x%HIST][port] = $urandom_range(3) != 0;
          req[port] <= '0;
          req[port].b.vld <= req_vld_hist[x%HIST][port];
          req[port].b.src <= PORT_W'(port);
          req[port].b.val <= CTR_W'(x);
        end
        for (int unsigned j = 0; j < K; j++) begin
          for (int unsigned s = 0; s < N; s++) begin
            crd_vld_hist[x%HIST][j][s] = $urandom_range(3) != 0;
            om_crd_next[j][s] <= '0;
            om_crd_next[j][s].b.vld <= crd_vld_hist[x%HIST][j][s];
            om_crd_next[j][s].b.out <= PORT_W'(j * N + s);
            om_crd_next[j][s].b.val <= CTR_W'(x);
          end
        end
      end
    end
  endtask

  // Tell whether a cycle lies in the time after a fault that the bound allows
  function automatic bit unsettled(input int unsigned cycle);
    if (FAULT == 0) return 1'b0;
    return cycle < BOUND || (cycle >= UPSET_CYCLE && cycle < UPSET_CYCLE + SETTLE);
  endfunction

  // Tell whether every select that slot t uses lies outside those times
  function automatic bit slot_clear(input int unsigned t);
    for (int unsigned cycle = 2 * t; cycle < 2 * t + SLOT_SPAN; cycle++) begin
      if (unsettled(cycle)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Compare every time base leaf with the core counter
  task automatic check_leaves();
    for (int unsigned leaf = 0; leaf < TB_LEAVES; leaf++) begin
      if (tb_leaf[leaf] != tb) begin
        if (unsettled(cycle_num)) begin
          seen[cycle_num>=UPSET_CYCLE][1]++;
        end else begin
          $fatal(1, "cycle %0d: time base leaf %0d is %0d/%0d, core counter %0d/%0d", cycle_num,
                 leaf, tb_leaf[leaf].slot, tb_leaf[leaf].ph, tb.slot, tb.ph);
        end
      end
      leaves_checked++;
    end
  endtask

  // Check the core's own comparison of every select with its table
  task automatic check_selects();
    if (!dut.ahead_ok || !dut.held_ok) begin
      if (unsettled(cycle_num)) begin
        seen[cycle_num>=UPSET_CYCLE][0]++;
      end else begin
        $fatal(1, "cycle %0d: a select is off its table (ahead %0d, held %0d)", cycle_num,
               dut.ahead_ok, dut.held_ok);
      end
    end
  endtask

  // Check every output against the schedule
  always @(posedge clk) begin
    if (rst_n) begin
      if (tb.slot != SLOT_W_MAX'(slot_num) || tb.ph != 1'(cycle_ph)) begin
        $fatal(1, "time base %0d/%0d expected %0d/%0d", tb.slot, tb.ph, slot_num, cycle_ph);
      end
      check_leaves();
      check_selects();
      if (slot_num >= VOMQ_IN_OFS + 1 && slot_clear(slot_num - VOMQ_IN_OFS)) begin
        check_cp_in(slot_num - VOMQ_IN_OFS, cycle_ph);
      end
      if (slot_num >= OM_IN_OFS + 1 && slot_clear(slot_num - OM_IN_OFS)) begin
        check_om_in(slot_num - OM_IN_OFS, cycle_ph);
      end
      if (slot_num >= LANE_LAT + 1 && slot_clear(slot_num - LANE_LAT)) begin
        check_lanes(slot_num - LANE_LAT);
        check_words(slot_num - LANE_LAT, cycle_ph);
      end
      drive_next();
      if (cycle_ph) slot_num++;
      cycle_ph = !cycle_ph;
      cycle_num++;
      if (FAULT != 0) begin
        quiet_o <= cycle_num < RESUME_LATE ||
            (cycle_num + 2 >= UPSET_CYCLE && cycle_num < RESUME_UPSET);
      end
    end
  end

  // Release the faulty lookup and the tree late, as a recovery miss would
  if (FAULT == 1) begin : g_late_im
    initial begin
      force dut.g_module[1].u_im_sel.rst_ni = 1'b0;
      @(posedge rst_n);
      repeat (LATE) @(negedge clk);
      release dut.g_module[1].u_im_sel.rst_ni;
    end
  end else if (FAULT == 2) begin : g_late_cim
    initial begin
      force dut.u_cim_sel.rst_ni = 1'b0;
      @(posedge rst_n);
      repeat (LATE) @(negedge clk);
      release dut.u_cim_sel.rst_ni;
    end
  end else if (FAULT == 3) begin : g_late_crd_im
    initial begin
      force dut.g_lane[1].u_crd_im_sel.rst_ni = 1'b0;
      @(posedge rst_n);
      repeat (LATE) @(negedge clk);
      release dut.g_lane[1].u_crd_im_sel.rst_ni;
    end
  end

  if (FAULT != 0) begin : g_late_tree
    initial begin
      force u_tree.rst_ni = 1'b0;
      @(posedge rst_n);
      repeat (TREE_LATE) @(negedge clk);
      release u_tree.rst_ni;
    end
  end

  // Upset one lookup count and the tree root in the middle of a cycle
  // Each flop takes the wrong value until the next clock edge loads it
  // again, as after a single event upset.
  if (FAULT != 0) begin : g_upset
    initial begin
      wait (rst_n && cycle_num == UPSET_CYCLE);
      @(negedge clk);
      case (FAULT)
        1: dut.u_cim_sel.count_q[1] = !dut.u_cim_sel.count_q[1];
        2: dut.g_module[0].u_im_sel.count_q[1] = !dut.g_module[0].u_im_sel.count_q[1];
        default: dut.u_com_sel.count_q[1] = !dut.u_com_sel.count_q[1];
      endcase
      u_tree.root_q.slot[0] = !u_tree.root_q.slot[0];
    end
  end

  task automatic check_cp_in(input int unsigned t, input bit ph);
    int src[CP];
    foreach (src[cp]) src[cp] = -1;
    for (int unsigned i = 0; i < K; i++) begin
      for (int unsigned s = 0; s < N; s++) begin
        int unsigned cp;
        cp = cim_of(i, s, t) * K + cim_out(i, t);
        if (src[cp] != -1) $fatal(1, "slot %0d: two inputs reach central point %0d", t, cp);
        src[cp] = i * N + s;
      end
    end
    for (int unsigned cp = 0; cp < CP; cp++) begin
      bit vld;
      vld = launch_vld_hist[t%HIST][src[cp]];
      if (cp_in[cp].vld != vld) $fatal(1, "slot %0d: cp %0d vld %0d", t, cp, cp_in[cp].vld);
      if (vld) begin
        if (cp_in[cp].sop != !ph) $fatal(1, "slot %0d: cp %0d sop", t, cp);
        if (cp_in[cp].beat[0][63:0] != tag(t, src[cp], ph)) begin
          $fatal(1, "slot %0d ph %0d: cp %0d has %h expected port %0d", t, ph, cp,
                 cp_in[cp].beat[0][63:0], src[cp]);
        end
        cells_checked++;
      end
    end
  endtask

  task automatic check_om_in(input int unsigned t, input bit ph);
    for (int unsigned r = 0; r < M; r++) begin
      for (int unsigned p = 0; p < K; p++) begin
        int unsigned j;
        bit vld;
        j   = com_om(p, t);
        vld = cp_vld_hist[(t+VOMQ_OUT_OFS)%HIST][r*K+p];
        if (om_in[j][r].vld != vld) $fatal(1, "slot %0d: om %0d input %0d vld", t, j, r);
        if (vld && om_in[j][r].beat[0][63:0] != tag(t + VOMQ_OUT_OFS, r * K + p, ph)) begin
          $fatal(1, "slot %0d ph %0d: om %0d input %0d has %h", t, ph, j, r,
                 om_in[j][r].beat[0][63:0]);
        end
        if (vld) cells_checked++;
      end
    end
  endtask

  task automatic check_lanes(input int unsigned x);
    for (int unsigned i = 0; i < K; i++) begin
      for (int unsigned s = 0; s < N; s++) begin
        int unsigned j;
        int unsigned lane;
        req_msg_t msg;
        crd_msg_t cmsg;
        int unsigned jc;
        j = cim_out(i, x);
        lane = cim_of(i, s, x);
        msg = om_req[j][lane];
        if (msg.b.vld != req_vld_hist[x%HIST][i*N+s]) begin
          $fatal(1, "slot %0d: request of port %0d missing at om %0d lane %0d", x, i * N + s, j,
                 lane);
        end
        if (msg.b.vld && (msg.b.src != PORT_W'(i * N + s) || msg.b.val != CTR_W'(x))) begin
          $fatal(1, "slot %0d: om %0d lane %0d carries port %0d slot %0d", x, j, lane, msg.b.src,
                 msg.b.val);
        end
        jc   = (i + x) % K;
        cmsg = crd[i*N+s];
        if (cmsg.b.vld != crd_vld_hist[x%HIST][jc][s]) begin
          $fatal(1, "slot %0d: credit for port %0d missing", x, i * N + s);
        end
        if (cmsg.b.vld && (cmsg.b.out != PORT_W'(jc * N + s) || cmsg.b.val != CTR_W'(x))) begin
          $fatal(1, "slot %0d: port %0d got credit %0d of slot %0d", x, i * N + s, cmsg.b.out,
                 cmsg.b.val);
        end
        msgs_checked++;
      end
    end
  endtask

  // Check the word lanes of the cycle, driven in the same phase LANE_LAT slots ago
  task automatic check_words(input int unsigned x, input bit ph);
    for (int unsigned i = 0; i < K; i++) begin
      for (int unsigned s = 0; s < N; s++) begin
        int unsigned j;
        int unsigned lane;
        int unsigned port;
        req_word_t expect_req;
        crd_word_t expect_crd;
        port = i * N + s;
        j = cim_out(i, x);
        lane = cim_of(i, s, x);
        expect_req = plane_req_word(x, ph, port, req_tag_hist[x%HIST][ph][port]);
        if (om_req_word[j][lane] != expect_req) begin
          $fatal(1, "slot %0d ph %0d: request word of port %0d not at om %0d lane %0d (%h)", x, ph,
                 port, j, lane, om_req_word[j][lane]);
        end
        expect_crd = plane_crd_word(x, ph, j * N + s, crd_tag_hist[x%HIST][ph][j*N+s]);
        if (crd_word[port] != expect_crd) begin
          $fatal(1, "slot %0d ph %0d: port %0d did not get the word of om %0d (%h)", x, ph, port,
                 j, crd_word[port]);
        end
        words_checked++;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    slot_num = 0;
    cycle_num = 0;
    cycle_ph = 0;
    leaves_checked = 0;
    seen = '{default: 0};
    quiet_o = 0;
    launch = '0;
    cp_out = '0;
    req = '0;
    om_crd_next = '0;
    om_crd = '0;
    req_word = '0;
    om_crd_word_next = '0;
    om_crd_word = '0;
    done_o = 0;
    void'($urandom(SEED));
    wait (start_i);
    if (FAULT != 0) quiet_o = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (FAULT != 0) begin
      $display("clos_core %0d ports: reset released, fault case %0d, lookup %0d and tree %0d %s",
               P, FAULT, LATE, TREE_LATE, "cycles late");
    end else begin
      $display("clos_core %0d ports: reset released", P);
    end
    // Slot 0 inputs are all idle, as driven in reset
    for (int unsigned h = 0; h < HIST; h++) begin
      launch_vld_hist[h] = '0;
      cp_vld_hist[h] = '0;
      req_vld_hist[h] = '0;
      crd_vld_hist[h] = '0;
      req_tag_hist[h] = '0;
      crd_tag_hist[h] = '0;
    end
    repeat (NUM_SLOTS / 3) begin
      repeat (6) @(posedge clk);
    end
    $display("clos_core %0d ports: %0d slots, %0d cells, %0d lane slots and %0d lane words checked",
             P, slot_num, cells_checked, msgs_checked, words_checked);
    $display("clos_core %0d ports: %0d time base leaf cycles checked", P, leaves_checked);
    if (cells_checked == 0 || msgs_checked == 0 || words_checked == 0 || leaves_checked == 0) begin
      $fatal(1, "nothing checked");
    end
    if (FAULT != 0) begin
      $display("clos_core %0d ports: select and leaf mismatches %0d and %0d after the release, %s",
               P, seen[0][0], seen[0][1], "all before the bound");
      $display("clos_core %0d ports: select and leaf mismatches %0d and %0d after the upset, %s",
               P, seen[1][0], seen[1][1], "all inside the bound");
      if (seen[0][0] == 0 || seen[0][1] == 0 || seen[1][0] == 0 || seen[1][1] == 0) begin
        $fatal(1, "a fault had no effect");
      end
    end
    done_o = 1;
  end

endmodule

module tb_clos_core;
  import msf_pkg::*;

  bit done_64;
  bit done_16;
  bit done_proof;
  bit late_start = 1'b0;
  bit late_done_64;
  bit late_done_16;
  bit late_done_proof;
  bit quiet_64;
  bit quiet_16;
  bit quiet_proof;
  bit late_quiet;

  // Run the three builds side by side
  // verilator lint_off PINCONNECTEMPTY
  clos_core_env #(
      .CFG (CFG_64),
      .SEED(777)
  ) u_env_64 (
      .start_i(1'b1),
      .quiet_o(),
      .done_o (done_64)
  );

  clos_core_env #(
      .CFG (CFG_16),
      .SEED(778)
  ) u_env_16 (
      .start_i(1'b1),
      .quiet_o(),
      .done_o (done_16)
  );

  clos_core_env #(
      .CFG (CFG_PROOF),
      .SEED(779)
  ) u_env_proof (
      .start_i(1'b1),
      .quiet_o(),
      .done_o (done_proof)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Run the fault cases after them
  // A $assertoff in Verilator switches off every assertion of the
  // simulation, not those of one core, so the cases with faults run alone.
  clos_core_env #(
      .CFG      (CFG_64),
      .SEED     (787),
      .NUM_SLOTS(1200),
      .FAULT    (1),
      .LATE     (1),
      .TREE_LATE(1)
  ) u_late_64 (
      .start_i(late_start),
      .quiet_o(quiet_64),
      .done_o (late_done_64)
  );

  clos_core_env #(
      .CFG      (CFG_16),
      .SEED     (788),
      .NUM_SLOTS(1200),
      .FAULT    (2),
      .LATE     (2),
      .TREE_LATE(1)
  ) u_late_16 (
      .start_i(late_start),
      .quiet_o(quiet_16),
      .done_o (late_done_16)
  );

  clos_core_env #(
      .CFG      (CFG_PROOF),
      .SEED     (789),
      .NUM_SLOTS(1200),
      .FAULT    (3),
      .LATE     (2),
      .TREE_LATE(2)
  ) u_late_proof (
      .start_i(late_start),
      .quiet_o(quiet_proof),
      .done_o (late_done_proof)
  );

  // Switch the assertions off while a fault case is inside its bound
  assign late_quiet = quiet_64 || quiet_16 || quiet_proof;

  always @(late_quiet) begin
    if (late_quiet) begin
      $assertoff;
      $display("tb_clos_core: assertions off at %0t", $time);
    end else begin
      $asserton;
      $display("tb_clos_core: assertions on at %0t", $time);
    end
  end

  initial begin
    wait (done_64 && done_16 && done_proof);
    $display("tb_clos_core: 64-port, 16-port and proof builds done, slot wrap at %0d included",
             1 << SLOT_W_MAX);
    late_start = 1'b1;
    wait (late_done_64 && late_done_16 && late_done_proof);
    $display("PASS tb_clos_core: three builds, and three with a late lookup, a late tree %s",
             "and upsets");
    $finish;
  end

endmodule
