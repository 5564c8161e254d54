// Shared building blocks testbench

module tb_common;
  import msf_pkg::*;

  localparam int unsigned FifoDepth = 5;
  localparam int unsigned ArbN = 5;
  localparam int unsigned RamDepth = 24;
  localparam int unsigned RamWidth = 20;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // SECDED widths used across the fabric
  logic [5:0] secded_done;

  tb_secded_case #(.DATA_W(14)) u_secded_14 (.done_o(secded_done[0]));
  tb_secded_case #(.DATA_W(16)) u_secded_16 (.done_o(secded_done[1]));
  tb_secded_case #(.DATA_W(17)) u_secded_17 (.done_o(secded_done[2]));
  tb_secded_case #(.DATA_W(30)) u_secded_30 (.done_o(secded_done[3]));
  tb_secded_case #(.DATA_W(38)) u_secded_38 (.done_o(secded_done[4]));
  tb_secded_case #(.DATA_W(64)) u_secded_64 (.done_o(secded_done[5]));

  // Header codec
  route_t hdr_route;
  meta_t  hdr_meta;
  hdr_t   hdr_enc;
  hdr_t   hdr_rx;
  route_t dec_route;
  meta_t  dec_meta;
  logic   dec_route_ok;
  logic   dec_meta_ok;
  logic   dec_corr;

  msf_hdr_enc u_hdr_enc (
      .route_i(hdr_route),
      .meta_i (hdr_meta),
      .hdr_o  (hdr_enc)
  );

  msf_hdr_dec u_hdr_dec (
      .hdr_i     (hdr_rx),
      .route_o   (dec_route),
      .meta_o    (dec_meta),
      .route_ok_o(dec_route_ok),
      .meta_ok_o (dec_meta_ok),
      .corr_o    (dec_corr)
  );

  // Beat codec
  logic  [BEAT_DATA_W-1:0] beat_data;
  beat_t                   beat_enc;
  beat_t                   beat_rx;
  logic  [BEAT_DATA_W-1:0] beat_data_dec;
  beat_t                   beat_fixed;
  logic                    beat_corr;
  logic                    beat_uncorr;

  msf_beat_enc u_beat_enc (
      .data_i(beat_data),
      .beat_o(beat_enc)
  );

  msf_beat_dec u_beat_dec (
      .beat_i  (beat_rx),
      .data_o  (beat_data_dec),
      .beat_o  (beat_fixed),
      .corr_o  (beat_corr),
      .uncorr_o(beat_uncorr)
  );

  // FIFO
  logic                             fifo_push;
  logic [                     15:0] fifo_wdata;
  logic                             fifo_full;
  logic                             fifo_pop;
  logic [                     15:0] fifo_head;
  logic                             fifo_empty;
  logic [$clog2(FifoDepth + 1)-1:0] fifo_count;

  msf_fifo #(
      .T    (logic [15:0]),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (fifo_push),
      .data_i (fifo_wdata),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (fifo_head),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  // Arbiter
  logic [        ArbN-1:0] arb_req;
  logic                    arb_adv;
  logic [        ArbN-1:0] arb_gnt;
  logic [$clog2(ArbN)-1:0] arb_idx;
  logic                    arb_vld;

  msf_rr_arb #(
      .N(ArbN)
  ) u_arb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (arb_req),
      .adv_i (arb_adv),
      .gnt_o (arb_gnt),
      .idx_o (arb_idx),
      .vld_o (arb_vld)
  );

  // RAMs
  logic                        sp_en;
  logic                        sp_we;
  logic [$clog2(RamDepth)-1:0] sp_addr;
  logic [        RamWidth-1:0] sp_wdata;
  logic [        RamWidth-1:0] sp_rdata;

  msf_ram_sp #(
      .WIDTH(RamWidth),
      .DEPTH(RamDepth)
  ) u_ram_sp (
      .clk_i  (clk),
      .en_i   (sp_en),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  logic                        tp_re;
  logic [$clog2(RamDepth)-1:0] tp_raddr;
  logic [        RamWidth-1:0] tp_rdata;
  logic                        tp_we;
  logic [$clog2(RamDepth)-1:0] tp_waddr;
  logic [        RamWidth-1:0] tp_wdata;

  msf_ram_1r1w #(
      .WIDTH(RamWidth),
      .DEPTH(RamDepth)
  ) u_ram_1r1w (
      .clk_i  (clk),
      .re_i   (tp_re),
      .raddr_i(tp_raddr),
      .rdata_o(tp_rdata),
      .we_i   (tp_we),
      .waddr_i(tp_waddr),
      .wdata_i(tp_wdata)
  );

  // Reset synchronizer
  logic sync_rst_n;

  msf_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(sync_rst_n)
  );

  // Reset synchronizer: release after two edges, assert at once
  task automatic test_rst_sync();
    repeat (2) @(posedge clk);
    if (sync_rst_n !== 1'b0) $fatal(1, "rst_sync: released during reset");
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (sync_rst_n !== 1'b0) $fatal(1, "rst_sync: released after one edge");
    @(posedge clk);
    #1;
    if (sync_rst_n !== 1'b1) $fatal(1, "rst_sync: not released after two edges");
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (sync_rst_n !== 1'b0) $fatal(1, "rst_sync: reset not asynchronous");
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    $display("rst_sync: passed");
  endtask

  function automatic route_cw_t flip_route(input route_cw_t cw, input int unsigned flips);
    int unsigned a;
    int unsigned b;
    a = $urandom_range($bits(route_cw_t) - 1);
    b = (a + 1 + $urandom_range($bits(route_cw_t) - 2)) % $bits(route_cw_t);
    cw[a] = ~cw[a];
    if (flips > 1) cw[b] = ~cw[b];
    return cw;
  endfunction

  function automatic meta_cw_t flip_meta(input meta_cw_t cw, input int unsigned flips);
    int unsigned a;
    int unsigned b;
    a = $urandom_range($bits(meta_cw_t) - 1);
    b = (a + 1 + $urandom_range($bits(meta_cw_t) - 2)) % $bits(meta_cw_t);
    cw[a] = ~cw[a];
    if (flips > 1) cw[b] = ~cw[b];
    return cw;
  endfunction

  task automatic expect_hdr(input string what, input route_t route, input meta_t meta,
                            input logic route_ok, input logic meta_ok, input logic corr);
    #1;
    if (dec_route_ok !== route_ok || dec_meta_ok !== meta_ok || dec_corr !== corr) begin
      $fatal(1, "hdr %s: route_ok %b meta_ok %b corr %b, expected %b %b %b", what, dec_route_ok,
             dec_meta_ok, dec_corr, route_ok, meta_ok, corr);
    end
    if (route_ok && dec_route !== route) begin
      $fatal(1, "hdr %s: route %h, expected %h", what, dec_route, route);
    end
    if (meta_ok && dec_meta !== meta) begin
      $fatal(1, "hdr %s: meta %h, expected %h", what, dec_meta, meta);
    end
  endtask

  // Header: copy fallback and disagreement
  task automatic test_hdr();
    hdr_t   good;
    hdr_t   other;
    route_t route;
    route_t route2;
    meta_t  meta;
    for (int t = 0; t < 500; t++) begin
      route = route_t'($urandom());
      meta  = meta_t'($urandom());
      do route2 = route_t'($urandom()); while (route2 == route);
      hdr_route = route2;
      hdr_meta  = meta;
      #1;
      other     = hdr_enc;
      hdr_route = route;
      #1;
      good = hdr_enc;
      if (good.ra !== good.rb || good.ra !== u_secded_16.ref_encode(
              route
          ) || good.mt !== u_secded_17.ref_encode(
              meta
          )) begin
        $fatal(1, "hdr: encoding of %h %h is %h", route, meta, good);
      end

      hdr_rx = good;
      expect_hdr("clean", route, meta, 1'b1, 1'b1, 1'b0);

      hdr_rx = good;
      hdr_rx.ra = flip_route(good.ra, 1);
      expect_hdr("copy A single", route, meta, 1'b1, 1'b1, 1'b1);

      hdr_rx = good;
      hdr_rx.rb = flip_route(good.rb, 1);
      expect_hdr("copy B single", route, meta, 1'b1, 1'b1, 1'b1);

      hdr_rx = good;
      hdr_rx.ra = flip_route(good.ra, 2);
      expect_hdr("copy A broken", route, meta, 1'b1, 1'b1, 1'b0);

      hdr_rx = good;
      hdr_rx.ra = flip_route(good.ra, 2);
      hdr_rx.rb = flip_route(good.rb, 1);
      expect_hdr("copy A broken, B single", route, meta, 1'b1, 1'b1, 1'b1);

      hdr_rx = good;
      hdr_rx.rb = flip_route(good.rb, 2);
      expect_hdr("copy B broken", route, meta, 1'b1, 1'b1, 1'b0);

      hdr_rx = good;
      hdr_rx.ra = flip_route(good.ra, 2);
      hdr_rx.rb = flip_route(good.rb, 2);
      expect_hdr("both broken", route, meta, 1'b0, 1'b1, 1'b0);

      hdr_rx = good;
      hdr_rx.rb = other.rb;
      expect_hdr("copies differ", route, meta, 1'b0, 1'b1, 1'b0);

      hdr_rx = good;
      hdr_rx.ra = flip_route(good.ra, 1);
      hdr_rx.rb = other.rb;
      expect_hdr("copies differ after correction", route, meta, 1'b0, 1'b1, 1'b1);

      hdr_rx = good;
      hdr_rx.mt = flip_meta(good.mt, 1);
      expect_hdr("meta single", route, meta, 1'b1, 1'b1, 1'b1);

      hdr_rx = good;
      hdr_rx.mt = flip_meta(good.mt, 2);
      expect_hdr("meta broken", route, meta, 1'b1, 1'b0, 1'b0);
    end
    $display("hdr: 500 headers, 11 cases each, passed");
  endtask

  // Beat: per-word correction and pass-through of broken words
  task automatic test_beat();
    logic [BEAT_DATA_W-1:0] data;
    beat_t good;
    int unsigned kind[WORDS_PER_BEAT];
    logic any_single;
    logic any_double;
    int unsigned a;
    int unsigned b;
    for (int t = 0; t < 1000; t++) begin
      for (int w = 0; w < int'(WORDS_PER_BEAT); w++)
      data[w*WORD_W+:WORD_W] = {$urandom(), $urandom()};
      beat_data = data;
      #1;
      good = beat_enc;
      beat_rx = good;
      any_single = 1'b0;
      any_double = 1'b0;
      for (int w = 0; w < int'(WORDS_PER_BEAT); w++) begin
        if (good[w] !== u_secded_64.ref_encode(data[w*WORD_W+:WORD_W])) begin
          $fatal(1, "beat: word %0d encoded as %h", w, good[w]);
        end
        kind[w] = $urandom_range(2);
        a = $urandom_range(WORD_CW_W - 1);
        b = (a + 1 + $urandom_range(WORD_CW_W - 2)) % WORD_CW_W;
        if (kind[w] >= 1) beat_rx[w][a] = ~beat_rx[w][a];
        if (kind[w] == 2) beat_rx[w][b] = ~beat_rx[w][b];
        any_single |= (kind[w] == 1);
        any_double |= (kind[w] == 2);
      end
      #1;
      if (beat_corr !== any_single || beat_uncorr !== any_double) begin
        $fatal(1, "beat: corr %b uncorr %b, expected %b %b", beat_corr, beat_uncorr, any_single,
               any_double);
      end
      for (int w = 0; w < int'(WORDS_PER_BEAT); w++) begin
        if (kind[w] == 2) begin
          if (beat_fixed[w] !== beat_rx[w]) $fatal(1, "beat: broken word %0d was altered", w);
        end else begin
          if (beat_fixed[w] !== good[w]) $fatal(1, "beat: word %0d not repaired", w);
          if (beat_data_dec[w*WORD_W+:WORD_W] !== data[w*WORD_W+:WORD_W]) begin
            $fatal(1, "beat: word %0d data %h", w, beat_data_dec[w*WORD_W+:WORD_W]);
          end
        end
      end
    end
    $display("beat: 1000 beats passed");
  endtask

  // FIFO against a queue
  task automatic test_fifo();
    logic [15:0] model[$];
    int unsigned push_pct;
    int unsigned seen_full;
    int unsigned seen_empty;
    int unsigned both;
    seen_full  = 0;
    seen_empty = 0;
    both       = 0;
    for (int cycle = 0; cycle < 6000; cycle++) begin
      @(negedge clk);
      if (fifo_empty !== (model.size() == 0) || fifo_full !== (model.size() == FifoDepth) ||
          int'(fifo_count) != model.size()) begin
        $fatal(1, "fifo: cycle %0d empty %b full %b count %0d, model holds %0d", cycle, fifo_empty,
               fifo_full, fifo_count, model.size());
      end
      if (model.size() != 0 && fifo_head !== model[0]) begin
        $fatal(1, "fifo: cycle %0d head %h, expected %h", cycle, fifo_head, model[0]);
      end
      seen_full += int'(fifo_full);
      seen_empty += int'(fifo_empty);

      case ((cycle / 300) % 3)
        0: push_pct = 80;
        1: push_pct = 20;
        default: push_pct = 50;
      endcase
      fifo_push  = !fifo_full && ($urandom_range(99) < push_pct);
      fifo_pop   = !fifo_empty && ($urandom_range(99) >= push_pct);
      fifo_wdata = 16'($urandom());
      both += int'(fifo_push && fifo_pop);

      @(posedge clk);
      if (fifo_pop) void'(model.pop_front());
      if (fifo_push) model.push_back(fifo_wdata);
    end
    @(negedge clk);
    fifo_push = 1'b0;
    fifo_pop  = 1'b0;
    if (seen_full == 0 || seen_empty == 0 || both == 0) begin
      $fatal(1, "fifo: stimulus missed a corner (full %0d empty %0d push+pop %0d)", seen_full,
             seen_empty, both);
    end
    $display("fifo: 6000 cycles passed (full %0d, empty %0d, push+pop %0d)", seen_full, seen_empty,
             both);
  endtask

  // Arbiter against a pointer model, then fairness
  task automatic test_arb();
    int unsigned ptr;
    int expect_idx;
    int unsigned waited[ArbN];
    int unsigned grants[ArbN];
    ptr = 0;
    for (int i = 0; i < int'(ArbN); i++) waited[i] = 0;
    for (int cycle = 0; cycle < 8000; cycle++) begin
      @(negedge clk);
      if (cycle < 4000) begin
        for (int i = 0; i < int'(ArbN); i++) begin
          if (!arb_req[i] || ($urandom_range(9) == 0)) arb_req[i] = ($urandom_range(2) != 0);
        end
        arb_adv = ($urandom_range(3) != 0);
      end else begin
        arb_req = '1;
        arb_adv = 1'b1;
        if (cycle == 4000) for (int i = 0; i < int'(ArbN); i++) grants[i] = 0;
      end
      #1;
      expect_idx = -1;
      for (int d = int'(ArbN) - 1; d >= 0; d--) begin
        if (arb_req[(ptr+d)%ArbN]) expect_idx = int'((ptr + d) % ArbN);
      end
      if (arb_vld !== (expect_idx >= 0)) $fatal(1, "arb: cycle %0d vld %b", cycle, arb_vld);
      if (expect_idx >= 0 && (int'(arb_idx) != expect_idx || arb_gnt !== ArbN'(1) << expect_idx))
        begin
        $fatal(1, "arb: cycle %0d req %b pointer %0d granted %b idx %0d, expected %0d", cycle,
               arb_req, ptr, arb_gnt, arb_idx, expect_idx);
      end
      if (expect_idx < 0 && arb_gnt !== '0) $fatal(1, "arb: grant %b without request", arb_gnt);

      @(posedge clk);
      if (arb_adv && expect_idx >= 0) begin
        ptr = (expect_idx + 1) % ArbN;
        if (cycle >= 4000) grants[expect_idx]++;
        for (int i = 0; i < int'(ArbN); i++) begin
          if (i == expect_idx || !arb_req[i]) waited[i] = 0;
          else waited[i]++;
          if (waited[i] >= ArbN) $fatal(1, "arb: input %0d passed over %0d times", i, waited[i]);
        end
      end
    end
    for (int i = 0; i < int'(ArbN); i++) begin
      if (grants[i] != 4000 / ArbN) $fatal(1, "arb: input %0d got %0d of 4000", i, grants[i]);
    end
    @(negedge clk);
    arb_req = '0;
    arb_adv = 1'b0;
    $display("arb: 8000 cycles passed, equal shares under full load");
  endtask

  // Single-port RAM: latency, hold and error injection through mem
  task automatic test_ram_sp();
    logic [RamWidth-1:0] model[RamDepth];
    logic [RamWidth-1:0] last_read;
    logic read_seen;
    read_seen = 1'b0;
    last_read = '0;
    for (int a = 0; a < int'(RamDepth); a++) begin
      @(negedge clk);
      sp_en    = 1'b1;
      sp_we    = 1'b1;
      sp_addr  = $clog2(RamDepth)'(a);
      sp_wdata = RamWidth'($urandom());
      model[a] = sp_wdata;
    end
    for (int cycle = 0; cycle < 3000; cycle++) begin
      @(negedge clk);
      if (read_seen && sp_rdata !== last_read) begin
        $fatal(1, "ram_sp: cycle %0d read %h, expected %h", cycle, sp_rdata, last_read);
      end
      if (cycle == 1500) begin
        u_ram_sp.g_flops.mem[7] = u_ram_sp.g_flops.mem[7] ^ RamWidth'(1);
        model[7] = model[7] ^ RamWidth'(1);
      end
      sp_en    = ($urandom_range(3) != 0);
      sp_we    = ($urandom_range(1) != 0);
      sp_addr  = $clog2(RamDepth)'($urandom_range(RamDepth - 1));
      sp_wdata = RamWidth'($urandom());
      @(posedge clk);
      if (sp_en && sp_we) model[sp_addr] = sp_wdata;
      if (sp_en && !sp_we) begin
        last_read = model[sp_addr];
        read_seen = 1'b1;
      end
    end
    @(negedge clk);
    sp_en = 1'b0;
    $display("ram_sp: 3000 cycles passed");
  endtask

  // Two-port RAM: read-before-write on the same address
  task automatic test_ram_1r1w();
    logic [RamWidth-1:0] model[RamDepth];
    logic [RamWidth-1:0] last_read;
    logic read_seen;
    int unsigned collisions;
    read_seen  = 1'b0;
    last_read  = '0;
    collisions = 0;
    for (int a = 0; a < int'(RamDepth); a++) begin
      @(negedge clk);
      tp_we    = 1'b1;
      tp_waddr = $clog2(RamDepth)'(a);
      tp_wdata = RamWidth'($urandom());
      model[a] = tp_wdata;
    end
    for (int cycle = 0; cycle < 3000; cycle++) begin
      @(negedge clk);
      if (read_seen && tp_rdata !== last_read) begin
        $fatal(1, "ram_1r1w: cycle %0d read %h, expected %h", cycle, tp_rdata, last_read);
      end
      tp_re = ($urandom_range(2) != 0);
      tp_we = ($urandom_range(2) != 0);
      tp_raddr = $clog2(RamDepth)'($urandom_range(RamDepth - 1));
      tp_waddr = ($urandom_range(3) == 0) ? tp_raddr :
          $clog2(RamDepth)'($urandom_range(RamDepth - 1));
      tp_wdata = RamWidth'($urandom());
      collisions += int'(tp_re && tp_we && tp_raddr == tp_waddr);
      @(posedge clk);
      if (tp_re) begin
        last_read = model[tp_raddr];
        read_seen = 1'b1;
      end
      if (tp_we) model[tp_waddr] = tp_wdata;
    end
    @(negedge clk);
    tp_re = 1'b0;
    tp_we = 1'b0;
    if (collisions == 0) $fatal(1, "ram_1r1w: no same-address read and write");
    $display("ram_1r1w: 3000 cycles passed, %0d same-address collisions", collisions);
  endtask

  initial begin
    hdr_route  = '0;
    hdr_meta   = '0;
    hdr_rx     = '0;
    beat_data  = '0;
    beat_rx    = '0;
    fifo_push  = 1'b0;
    fifo_pop   = 1'b0;
    fifo_wdata = '0;
    arb_req    = '0;
    arb_adv    = 1'b0;
    sp_en      = 1'b0;
    sp_we      = 1'b0;
    sp_addr    = '0;
    sp_wdata   = '0;
    tp_re      = 1'b0;
    tp_we      = 1'b0;
    tp_raddr   = '0;
    tp_waddr   = '0;
    tp_wdata   = '0;
    rst_n      = 1'b0;

    test_rst_sync();

    wait (&secded_done);
    $display("secded: all widths passed");

    test_hdr();
    test_beat();
    test_fifo();
    test_arb();
    test_ram_sp();
    test_ram_1r1w();

    $display("PASS tb_common");
    $finish;
  end

  // Stop a hung run
  initial begin
    #50ms;
    $fatal(1, "tb_common: timeout");
  end

endmodule
