// VOMQ bank unit testbench

module vomq_bank_env
  import msf_pkg::*;
#(
    parameter cfg_t        CFG        = CFG_64,
    parameter int unsigned COM_IN_IDX = 0,
    parameter int unsigned SEED       = 1,
    parameter int unsigned NUM_SLOTS  = 16000
) (
    output bit done_o
);

  localparam int unsigned K = CFG.k;
  localparam int unsigned N = CFG.n;
  localparam int unsigned DEPTH = CFG.vomq_depth;
  localparam int unsigned CELL_W = HDR_W + 2 * BEAT_W;
  localparam int unsigned HIST = 16;

  typedef enum int {
    INJ_NONE,
    INJ_DATA_SINGLE,
    INJ_DATA_DOUBLE,
    INJ_HDR_SINGLE,
    INJ_META_DOUBLE,
    INJ_COPY_A_DOUBLE,
    INJ_ROUTE_DOUBLE
  } inj_e;

  typedef struct {
    route_t                 route;
    meta_t                  meta;
    logic [BEAT_DATA_W-1:0] data0;
    logic [BEAT_DATA_W-1:0] data1;
    int unsigned            addr;
    int unsigned            wr_slot;
    bit                     check_meta;
    bit                     check_data;
    bit                     injected;
  } entry_t;

  logic clk;
  logic rst_n;
  tb_t tb_q;
  link_t in_link;
  link_t out_link;
  logic [K-1:0][5:0] occ;
  logic [SLOT_W_MAX-1:0] occ_slot;
  cp_ev_t ev;

  // Stimulus registers and their encoders
  logic gen_vld_q;
  route_t gen_route_q;
  meta_t gen_meta_q;
  logic [BEAT_DATA_W-1:0] gen_data0_q;
  logic [BEAT_DATA_W-1:0] gen_data1_q;
  hdr_t gen_flip_q;
  hdr_t gen_hdr;
  beat_t gen_beat0;
  beat_t gen_beat1;

  // Output checkers
  route_t chk_route;
  meta_t chk_meta;
  logic chk_route_ok;
  logic chk_meta_ok;
  logic chk_hdr_corr;
  logic [BEAT_DATA_W-1:0] chk_data;
  beat_t chk_beat_unused;
  logic chk_data_corr;
  logic chk_data_uncorr;

  entry_t queue[K][$];
  int unsigned wr_count[K];
  entry_t expect_out[int];
  int unsigned occ_hist[HIST][K];
  int unsigned occ_hist_slot[HIST];
  int unsigned exp_corr;
  int unsigned exp_uncorr;
  int unsigned exp_drop;
  int unsigned got_corr;
  int unsigned got_uncorr;
  int unsigned got_drop;
  int unsigned cells_out;
  int unsigned occ_checks;
  int unsigned full_hits;
  int unsigned inj_count[inj_e];

  int unsigned slot_num;
  int unsigned load_pct;
  int hot_om;
  logic [SLOT_W_MAX-1:0] last_occ_slot;

  msf_vomq_bank #(
      .CFG(CFG)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .com_in_idx_i(MOD_W'(COM_IN_IDX)),
      .tb_i        (tb_q),
      .in_i        (in_link),
      .out_o       (out_link),
      .occ_o       (occ),
      .occ_slot_o  (occ_slot),
      .ev_o        (ev)
  );

  msf_hdr_enc u_gen_hdr (
      .route_i(gen_route_q),
      .meta_i (gen_meta_q),
      .hdr_o  (gen_hdr)
  );

  msf_beat_enc u_gen_beat0 (
      .data_i(gen_data0_q),
      .beat_o(gen_beat0)
  );

  msf_beat_enc u_gen_beat1 (
      .data_i(gen_data1_q),
      .beat_o(gen_beat1)
  );

  msf_hdr_dec u_chk_hdr (
      .hdr_i     (out_link.hdr),
      .route_o   (chk_route),
      .meta_o    (chk_meta),
      .route_ok_o(chk_route_ok),
      .meta_ok_o (chk_meta_ok),
      .corr_o    (chk_hdr_corr)
  );

  msf_beat_dec u_chk_beat (
      .beat_i  (out_link.beat),
      .data_o  (chk_data),
      .beat_o  (chk_beat_unused),
      .corr_o  (chk_data_corr),
      .uncorr_o(chk_data_uncorr)
  );

  // Drive both beats from the stimulus registers
  always_comb begin
    in_link      = '0;
    in_link.vld  = gen_vld_q;
    in_link.sop  = gen_vld_q && !tb_q.ph;
    in_link.hdr  = gen_hdr ^ gen_flip_q;
    in_link.beat = tb_q.ph ? gen_beat1 : gen_beat0;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Time base
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_q <= '0;
    end else begin
      tb_q.ph <= ~tb_q.ph;
      if (tb_q.ph) tb_q.slot <= tb_q.slot + 1'b1;
    end
  end

  function automatic int unsigned served_om(input int unsigned s);
    return (COM_IN_IDX + K - (s % K)) % K;
  endfunction

  function automatic int unsigned om_of(input logic [PORT_W-1:0] dst);
    return (int'(dst) / N) % K;
  endfunction

  function automatic logic [BEAT_DATA_W-1:0] rand_data();
    logic [BEAT_DATA_W-1:0] d;
    for (int w = 0; w < BEAT_DATA_W / 32; w++) d[w*32+:32] = $urandom();
    return d;
  endfunction

  // Flip bits of a stored cell
  task automatic flip_mem(input int unsigned addr, input int unsigned bit_pos);
    logic [CELL_W-1:0] word;
    word = dut.u_ram.g_flops.mem[addr];
    word[bit_pos] = ~word[bit_pos];
    dut.u_ram.g_flops.mem[addr] = word;
  endtask

  function automatic int unsigned hdr_base();
    return 2 * BEAT_W;
  endfunction

  function automatic int unsigned two_distinct(input int unsigned width, output int unsigned b);
    int unsigned a;
    a = $urandom_range(width - 1);
    do b = $urandom_range(width - 1); while (b == a);
    return a;
  endfunction

  // Corrupt one queued cell in the RAM
  task automatic inject_mem();
    int unsigned j;
    int unsigned idx;
    int unsigned a;
    int unsigned b;
    int unsigned base;
    inj_e kind;
    entry_t e;
    j = $urandom_range(K - 1);
    if (queue[j].size() == 0) return;
    idx = $urandom_range(queue[j].size() - 1);
    e   = queue[j][idx];
    if (e.injected || e.wr_slot >= slot_num) return;
    kind = inj_e'($urandom_range(int'(INJ_ROUTE_DOUBLE), int'(INJ_DATA_SINGLE)));
    base = hdr_base();
    case (kind)
      INJ_DATA_SINGLE: begin
        flip_mem(e.addr, $urandom_range(2 * BEAT_W - 1));
        if (!(e.route.vd || e.route.drp)) exp_corr++;
      end
      INJ_DATA_DOUBLE: begin
        a = $urandom_range(2 * WORDS_PER_BEAT - 1);
        flip_mem(e.addr, a * WORD_CW_W + two_distinct(WORD_CW_W, b));
        flip_mem(e.addr, a * WORD_CW_W + b);
        if (!(e.route.vd || e.route.drp)) begin
          exp_uncorr++;
          e.meta.err   = 1'b1;
          e.check_data = 0;
        end
      end
      INJ_HDR_SINGLE: begin
        flip_mem(e.addr, base + $urandom_range(HDR_W - 1));
        exp_corr++;
      end
      INJ_META_DOUBLE: begin
        a = two_distinct($bits(meta_cw_t), b);
        flip_mem(e.addr, base + a);
        flip_mem(e.addr, base + b);
        exp_drop++;
        e.route.drp  = 1'b1;
        e.check_meta = 0;
        e.check_data = 0;
      end
      INJ_COPY_A_DOUBLE: begin
        a = two_distinct($bits(route_cw_t), b);
        flip_mem(e.addr, base + $bits(meta_cw_t) + $bits(route_cw_t) + a);
        flip_mem(e.addr, base + $bits(meta_cw_t) + $bits(route_cw_t) + b);
        exp_corr++;
      end
      default: begin
        hdr_t raw;
        a = two_distinct($bits(route_cw_t), b);
        flip_mem(e.addr, base + $bits(meta_cw_t) + $bits(route_cw_t) + a);
        flip_mem(e.addr, base + $bits(meta_cw_t) + $bits(route_cw_t) + b);
        a = two_distinct($bits(route_cw_t), b);
        flip_mem(e.addr, base + $bits(meta_cw_t) + a);
        flip_mem(e.addr, base + $bits(meta_cw_t) + b);
        raw = dut.u_ram.g_flops.mem[e.addr][base+:HDR_W];
        exp_drop++;
        exp_uncorr++;
        e.route = raw.ra.r;
        e.route.vd = 1'b0;
        e.route.drp = 1'b1;
        e.route.dst = PORT_W'(j * N + (int'(raw.ra.r.dst) % N));
        e.check_meta = 0;
        e.check_data = 0;
      end
    endcase
    e.injected = 1;
    queue[j][idx] = e;
    inj_count[kind]++;
  endtask

  // Pick the arrival of a logical slot and apply the model's service
  task automatic model_slot(input int unsigned s, input int unsigned x);
    int unsigned js;
    int unsigned room[K];
    int unsigned candidates[$];
    int unsigned pick;
    inj_e kind;
    entry_t e;
    hdr_t flip;
    route_t raw_a;
    route_t clean_route;
    int unsigned a;
    int unsigned b;
    int unsigned ja;

    // Serve the scheduled VOMQ first
    js = served_om(s);
    if (queue[js].size() != 0) begin
      expect_out[x+VOMQ_OUT_OFS-VOMQ_IN_OFS] = queue[js].pop_front();
    end

    for (int unsigned j = 0; j < K; j++) room[j] = DEPTH - queue[j].size();

    gen_vld_q  <= 1'b0;
    gen_flip_q <= '0;
    if ($urandom_range(99) < load_pct) begin
      e.route = '0;
      e.meta  = '0;
      if (hot_om >= 0 && $urandom_range(99) < 70) begin
        e.route.dst = PORT_W'(hot_om * N + $urandom_range(N - 1));
      end else begin
        e.route.dst = PORT_W'($urandom_range(K * N - 1));
      end
      if (room[om_of(e.route.dst)] == 0) begin
        for (int unsigned j = 0; j < K; j++) if (room[j] != 0) candidates.push_back(j);
        full_hits++;
        if (candidates.size() == 0) begin
          e.route.dst = '1;
        end else begin
          pick = candidates[$urandom_range(candidates.size()-1)];
          e.route.dst = PORT_W'(pick * N + $urandom_range(N - 1));
        end
      end
      if (e.route.dst != '1) begin
        e.route.src = PORT_W'($urandom_range(K * N - 1));
        e.route.cls = CLS_W'($urandom_range(NUM_CLS - 1));
        e.route.vd = $urandom_range(99) < 5;
        e.route.drp = !e.route.vd && $urandom_range(99) < 3;
        e.meta.seq = SEQ_W'($urandom());
        e.meta.err = $urandom_range(99) < 3;
        e.data0 = (e.route.vd || e.route.drp) ? '0 : rand_data();
        e.data1 = (e.route.vd || e.route.drp) ? '0 : rand_data();
        e.check_meta = 1;
        e.check_data = !(e.route.vd || e.route.drp);
        e.injected = 0;
        e.wr_slot = x;
        flip = '0;
        clean_route = e.route;
        ja = om_of(e.route.dst);

        // Corrupt the arriving header now and then
        kind = INJ_NONE;
        if ($urandom_range(99) < 6)
          kind = inj_e'($urandom_range(int'(INJ_ROUTE_DOUBLE), int'(INJ_HDR_SINGLE)));
        case (kind)
          INJ_HDR_SINGLE: begin
            flip[$urandom_range(HDR_W-1)] = 1'b1;
            exp_corr++;
          end
          INJ_META_DOUBLE: begin
            a = two_distinct($bits(meta_cw_t), b);
            flip[a] = 1'b1;
            flip[b] = 1'b1;
            exp_drop++;
            e.route.drp  = 1'b1;
            e.check_meta = 0;
            e.check_data = 0;
          end
          INJ_COPY_A_DOUBLE: begin
            a = two_distinct($bits(route_cw_t), b);
            flip[$bits(meta_cw_t)+$bits(route_cw_t)+a] = 1'b1;
            flip[$bits(meta_cw_t)+$bits(route_cw_t)+b] = 1'b1;
            exp_corr++;
          end
          INJ_ROUTE_DOUBLE: begin
            a = two_distinct($bits(route_cw_t), b);
            flip[$bits(meta_cw_t)+$bits(route_cw_t)+a] = 1'b1;
            flip[$bits(meta_cw_t)+$bits(route_cw_t)+b] = 1'b1;
            a = two_distinct($bits(route_cw_t), b);
            flip[$bits(meta_cw_t)+a] = 1'b1;
            flip[$bits(meta_cw_t)+b] = 1'b1;
            raw_a = e.route ^ flip.ra.r;
            ja = om_of(raw_a.dst);
            if (room[ja] == 0) begin
              flip = '0;
              kind = INJ_NONE;
              ja   = om_of(e.route.dst);
            end else begin
              exp_drop++;
              exp_uncorr++;
              e.route = raw_a;
              e.route.vd = 1'b0;
              e.route.drp = 1'b1;
              e.check_meta = 0;
              e.check_data = 0;
            end
          end
          default: ;
        endcase
        if (kind != INJ_NONE) begin
          e.injected = 1;
          inj_count[kind]++;
        end

        e.addr = ja * DEPTH + (wr_count[ja] % DEPTH);
        wr_count[ja]++;
        queue[ja].push_back(e);
        gen_vld_q   <= 1'b1;
        gen_route_q <= clean_route;
        gen_meta_q  <= e.meta;
        gen_data0_q <= e.data0;
        gen_data1_q <= e.data1;
        gen_flip_q  <= flip;
      end
    end

    // Record the occupancy after service and arrival
    occ_hist_slot[s%HIST] = s % (1 << SLOT_W_MAX);
    for (int unsigned j = 0; j < K; j++) occ_hist[s%HIST][j] = queue[j].size();
  endtask

  // Check one output beat against the model
  task automatic check_output(input int unsigned x, input logic ph);
    entry_t e;
    if (!expect_out.exists(int'(x))) begin
      if (out_link.vld) $fatal(1, "slot %0d: unexpected output", x);
      return;
    end
    e = expect_out[int'(x)];
    if (!out_link.vld) $fatal(1, "slot %0d ph %0d: missing output", x, ph);
    if (out_link.sop != !ph) $fatal(1, "slot %0d ph %0d: wrong sop", x, ph);
    if (!ph) begin
      if (!chk_route_ok || !chk_meta_ok || chk_hdr_corr) begin
        $fatal(1, "slot %0d: output header not a clean codeword", x);
      end
      if (chk_route != e.route) begin
        $fatal(1, "slot %0d: route %h expected %h", x, chk_route, e.route);
      end
      if (e.check_meta && chk_meta != e.meta) begin
        $fatal(1, "slot %0d: meta %h expected %h", x, chk_meta, e.meta);
      end
    end
    if (e.check_data) begin
      if (chk_data_corr || chk_data_uncorr) $fatal(1, "slot %0d: output beat not clean", x);
      if (chk_data != (ph ? e.data1 : e.data0)) $fatal(1, "slot %0d ph %0d: data mismatch", x, ph);
    end
    if (ph) begin
      expect_out.delete(int'(x));
      cells_out++;
    end
  endtask

  // Compare every cycle and prepare the next one
  always @(posedge clk) begin
    if (rst_n) begin
      check_output(slot_num, tb_q.ph);
      got_corr += int'(ev.ecc_corr);
      got_uncorr += int'(ev.ecc_uncorr);
      got_drop += int'(ev.hdr_drop);

      if (occ_slot != last_occ_slot) begin
        int unsigned h;
        h = int'(occ_slot) % HIST;
        if (slot_num >= 2) begin
          if (occ_hist_slot[h] != int'(occ_slot)) begin
            $fatal(1, "slot %0d: no model occupancy for slot %0d", slot_num, occ_slot);
          end
          for (int unsigned j = 0; j < K; j++) begin
            if (occ[j] != 6'(occ_hist[h][j])) begin
              $fatal(1, "slot %0d: VOMQ %0d occupancy %0d expected %0d", occ_slot, j, occ[j],
                     occ_hist[h][j]);
            end
          end
          occ_checks++;
        end
        last_occ_slot <= occ_slot;
      end

      if (tb_q.ph) begin
        slot_num++;
        model_slot(slot_num - VOMQ_IN_OFS, slot_num);
      end
    end
  end

  // Corrupt stored cells in the second cycle of some slots
  always @(negedge clk) begin
    if (rst_n && tb_q.ph && slot_num > 4 && $urandom_range(99) < 4) inject_mem();
  end

  initial begin
    void'($urandom(SEED));
    done_o = 0;
    rst_n = 1'b0;
    gen_vld_q = 1'b0;
    gen_flip_q = '0;
    gen_route_q = '0;
    gen_meta_q = '0;
    gen_data0_q = '0;
    gen_data1_q = '0;
    last_occ_slot = '1;
    slot_num = 0;
    load_pct = 0;
    hot_om = -1;
    for (int unsigned h = 0; h < HIST; h++) occ_hist_slot[h] = '1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    $display("vomq_bank %0d ports: reset released, COM_IN_IDX %0d", K * N, COM_IN_IDX);
    for (int phase = 0; phase < 5; phase++) begin
      case (phase)
        0: begin
          load_pct = 100;
          hot_om   = 2;
        end
        1: begin
          load_pct = 95;
          hot_om   = -1;
        end
        2: begin
          load_pct = 100;
          hot_om   = 6;
        end
        3: begin
          load_pct = 30;
          hot_om   = -1;
        end
        default: begin
          load_pct = 0;
          hot_om   = -1;
        end
      endcase
      repeat (2 * NUM_SLOTS / 5) @(posedge clk);
      $display(
          "vomq_bank %0d ports: phase %0d done at slot %0d, %0d cells out, %0d occupancy checks",
          K * N, phase, slot_num, cells_out, occ_checks);
    end

    // Everything must have drained
    for (int unsigned j = 0; j < K; j++) begin
      if (queue[j].size() != 0 || occ[j] != 0) $fatal(1, "VOMQ %0d not empty at the end", j);
    end
    if (expect_out.num() != 0) $fatal(1, "%0d cells still expected", expect_out.num());
    $display("vomq_bank %0d ports: events corr %0d/%0d uncorr %0d/%0d drop %0d/%0d", K * N,
             got_corr, exp_corr, got_uncorr, exp_uncorr, got_drop, exp_drop);
    if (got_corr != exp_corr || got_uncorr != exp_uncorr || got_drop != exp_drop) begin
      $fatal(1, "event counts differ from the model");
    end
    for (int kind = int'(INJ_DATA_SINGLE); kind <= int'(INJ_ROUTE_DOUBLE); kind++) begin
      inj_e kind_e;
      kind_e = inj_e'(kind);
      $display("vomq_bank %0d ports: injected %s x %0d", K * N, kind_e.name(), inj_count[kind_e]);
      if (inj_count[kind_e] == 0) $fatal(1, "no injection of kind %s", kind_e.name());
    end
    if (full_hits == 0) $fatal(1, "no VOMQ ever reached its depth");
    $display("vomq_bank %0d ports: %0d arrivals redirected from a full VOMQ", K * N, full_hits);
    $display("vomq_bank %0d ports: done, %0d cells, %0d occupancy checks", K * N, cells_out,
             occ_checks);
    done_o = 1;
  end

endmodule

module tb_vomq_bank;
  import msf_pkg::*;

  bit done_64;
  bit done_16;
  bit done_proof;

  // Run the three builds side by side
  vomq_bank_env #(
      .CFG(CFG_64),
      .COM_IN_IDX(5),
      .SEED(20261)
  ) u_env_64 (
      .done_o(done_64)
  );

  vomq_bank_env #(
      .CFG(CFG_16),
      .COM_IN_IDX(2),
      .SEED(20262)
  ) u_env_16 (
      .done_o(done_16)
  );

  vomq_bank_env #(
      .CFG(CFG_PROOF),
      .COM_IN_IDX(1),
      .SEED(20263)
  ) u_env_proof (
      .done_o(done_proof)
  );

  initial begin
    wait (done_64 && done_16 && done_proof);
    $display("PASS tb_vomq_bank: 64-port, 16-port and proof builds");
    $finish;
  end

endmodule
