// Clos core unit testbench

module clos_core_env
  import msf_pkg::*;
#(
    parameter cfg_t        CFG  = CFG_64,
    parameter int unsigned SEED = 1
) (
    output bit done_o
);

  localparam int unsigned N = CFG.n;
  localparam int unsigned K = CFG.k;
  localparam int unsigned M = CFG.m;
  localparam int unsigned P = N * K;
  localparam int unsigned CP = M * K;
  localparam int unsigned NUM_SLOTS = 3000;
  localparam int unsigned HIST = 8;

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

  int unsigned slot_num;
  bit cycle_ph;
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

  // Check every output against the schedule
  always @(posedge clk) begin
    if (rst_n) begin
      if (tb.slot != SLOT_W_MAX'(slot_num) || tb.ph != 1'(cycle_ph)) begin
        $fatal(1, "time base %0d/%0d expected %0d/%0d", tb.slot, tb.ph, slot_num, cycle_ph);
      end
      if (slot_num >= VOMQ_IN_OFS + 1) check_cp_in(slot_num - VOMQ_IN_OFS, cycle_ph);
      if (slot_num >= OM_IN_OFS + 1) check_om_in(slot_num - OM_IN_OFS, cycle_ph);
      if (slot_num >= LANE_LAT + 1) check_lanes(slot_num - LANE_LAT);
      if (slot_num >= LANE_LAT + 1) check_words(slot_num - LANE_LAT, cycle_ph);
      drive_next();
      if (cycle_ph) slot_num++;
      cycle_ph = !cycle_ph;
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
    cycle_ph = 0;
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
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("clos_core %0d ports: reset released", P);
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
    if (cells_checked == 0 || msgs_checked == 0 || words_checked == 0) $fatal(1, "nothing checked");
    done_o = 1;
  end

endmodule

module tb_clos_core;
  import msf_pkg::*;

  bit done_64;
  bit done_16;
  bit done_proof;

  // Run the three builds side by side
  clos_core_env #(
      .CFG (CFG_64),
      .SEED(777)
  ) u_env_64 (
      .done_o(done_64)
  );

  clos_core_env #(
      .CFG (CFG_16),
      .SEED(778)
  ) u_env_16 (
      .done_o(done_16)
  );

  clos_core_env #(
      .CFG (CFG_PROOF),
      .SEED(779)
  ) u_env_proof (
      .done_o(done_proof)
  );

  initial begin
    wait (done_64 && done_16 && done_proof);
    $display("PASS tb_clos_core: 64-port, 16-port and proof builds, slot wrap at %0d included",
             1 << SLOT_W_MAX);
    $finish;
  end

endmodule
