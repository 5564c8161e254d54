// Register block and statistics unit testbench

module tb_regs;
  import msf_pkg::*;

  localparam cfg_t CFG = CFG_64;
  localparam int unsigned P = CFG.n * CFG.k;
  localparam int unsigned CP = CFG.m * CFG.k;
  localparam int unsigned K = CFG.k;
  localparam int unsigned NUM_EV = 32;
  localparam int unsigned STAT_BASE = 'h1000;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
    bit          writable;
    bit          readable;
  } reg_desc_t;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  cfg_regs_t cfg;
  logic [7:0] share;
  logic stat_rd;
  logic [10:0] stat_addr;
  logic stat_vld;
  logic [31:0] stat_data;
  in_ev_t [P-1:0] in_ev;
  eg_ev_t [P-1:0] eg_ev;
  cp_ev_t [CP-1:0] cp_ev;
  om_ev_t [K-1:0] om_ev;

  reg_desc_t regs[$];
  logic [31:0] model[logic [15:0]];
  longint unsigned stat_model[64][NUM_EV];
  int unsigned checks;
  int unsigned max_stat_waits;

  msf_regs #(
      .CFG(CFG)
  ) dut_regs (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .pprot_i    (3'b000),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .irq_o      (irq),
      .cfg_o      (cfg),
      .share_o    (share),
      .stat_rd_o  (stat_rd),
      .stat_addr_o(stat_addr),
      .stat_vld_i (stat_vld),
      .stat_data_i(stat_data),
      .in_ev_i    (in_ev),
      .eg_ev_i    (eg_ev),
      .cp_ev_i    (cp_ev),
      .om_ev_i    (om_ev)
  );

  msf_stats #(
      .CFG(CFG)
  ) dut_stats (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .in_ev_i  (in_ev),
      .eg_ev_i  (eg_ev),
      .cp_ev_i  (cp_ev),
      .om_ev_i  (om_ev),
      .rd_i     (stat_rd),
      .rd_addr_i(stat_addr),
      .rd_vld_o (stat_vld),
      .rd_data_o(stat_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Check that pslverr is low whenever it is not sampled, in reset too
  int unsigned pslverr_checks;

  always @(negedge clk) begin
    if (pslverr !== 1'b0 && !(pready === 1'b1 && psel && penable)) begin
      $fatal(1, "pslverr %b outside the completing cycle (pready %b, rst_n %b)", pslverr, pready,
             rst_n);
    end
    pslverr_checks++;
  end

  // Register table
  task automatic add_reg(input logic [15:0] addr, input logic [31:0] reset, input logic [31:0] mask,
                         input bit writable, input bit readable = 1);
    reg_desc_t d;
    d.addr = addr;
    d.reset = reset;
    d.mask = mask;
    d.writable = writable;
    d.readable = readable;
    regs.push_back(d);
  endtask

  function automatic int find_reg(input logic [15:0] addr);
    foreach (regs[i]) if (regs[i].addr == addr) return i;
    return -1;
  endfunction

  task automatic build_table();
    add_reg('h0000, 32'h4D534643, '0, 0);
    add_reg('h0004, 32'h00010000, '0, 0);
    add_reg('h0008, {8'd0, 8'(CFG.m), 8'(CFG.k), 8'(CFG.n)}, '0, 0);
    add_reg('h000C, 0, '0, 0);
    add_reg('h0010, 0, 32'h1, 1);
    add_reg('h0014, 128, 32'hFF, 1);
    add_reg('h0018, 64, 32'h7F, 1);
    add_reg('h001C, 1024, 32'hFFFF, 1);
    add_reg('h0020, 4096, 32'hFFFF, 1);
    add_reg('h0024, 0, 32'hF, 1);
    add_reg('h0028, 8, 32'hFF, 1);
    add_reg('h002C, 32'h00010101, 32'hFFFFFF, 1);
    add_reg('h0030, 32'h00010101, 32'hFFFFFF, 1);
    add_reg('h0038, 8, 32'hFF, 1);
    add_reg('h0040, 32'hFFFFFFFF, 32'hFFFFFFFF, 1);
    add_reg('h0044, 32'hFFFFFFFF, 32'hFFFFFFFF, 1);
    add_reg('h0048, 32'hFFFFFFFF, 32'hFFFFFFFF, 1);
    add_reg('h004C, 32'hFFFFFFFF, 32'hFFFFFFFF, 1);
    add_reg('h0080, 0, 32'h1FF, 1);
    add_reg('h0084, 0, 32'h1FF, 1);
    add_reg('h0088, 0, 32'h1FF, 1, 0);
    add_reg('h0090, 0, '0, 0);
    add_reg('h0094, 0, '0, 0);
    add_reg('h0098, 0, 32'h1, 1, 0);
    foreach (regs[i]) model[regs[i].addr] = regs[i].reset;
  endtask

  // One APB transfer with its wait states counted
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int waits);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > 200) $fatal(1, "APB transfer to %h never completed", addr);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected,
                             input bit exp_err = 0);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(0, addr, '0, '0, rdata, err, waits);
    if (err != exp_err) $fatal(1, "read %h: pslverr %0d expected %0d", addr, err, exp_err);
    if (!exp_err && rdata != expected) begin
      $fatal(1, "read %h: %h expected %h", addr, rdata, expected);
    end
    if (32'(addr) < STAT_BASE && waits != 1) $fatal(1, "read %h: %0d wait states", addr, waits);
    checks++;
  endtask

  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input bit exp_err);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1, addr, data, strb, rdata, err, waits);
    if (err != exp_err) $fatal(1, "write %h: pslverr %0d expected %0d", addr, err, exp_err);
    if (waits != 1) $fatal(1, "write %h: %0d wait states", addr, waits);
    checks++;
  endtask

  function automatic logic [31:0] strb_mask(input logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) m[b*8+:8] = {8{strb[b]}};
    return m;
  endfunction

  // Model a write to a writable register and return whether it is refused
  function automatic bit model_write(input logic [15:0] addr, input logic [31:0] data,
                                     input logic [3:0] strb);
    int i;
    logic [31:0] merged;
    i = find_reg(addr);
    if (i < 0 || !regs[i].writable) return 1;
    merged = (model[addr] & ~strb_mask(strb)) | (data & strb_mask(strb));
    merged &= regs[i].mask;
    if (addr == 'h0014 && (merged[7:0] == 0 || merged[7:0] > 128)) return 1;
    if (addr == 'h0080 || addr == 'h0088 || addr == 'h0098) return 0;
    model[addr] = merged;
    return 0;
  endfunction

  task automatic check_all_regs();
    foreach (regs[i]) begin
      read_expect(regs[i].addr, regs[i].readable ? model[regs[i].addr] : 32'h0);
    end
  endtask

  // Count cycles since reset for the table-clearing window
  int unsigned init_edges;
  bit cfg_live;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_edges = 0;
    end else if (init_edges < INIT_CYCLES + 2) begin
      init_edges++;
    end
    model['h000C] = 32'(init_edges >= INIT_CYCLES);
    cfg_live = init_edges >= INIT_CYCLES + 1;
  end

  // Configuration outputs follow the registers
  task automatic check_cfg();
    logic [7:0] cap;
    logic [6:0] idle;
    @(negedge clk);
    @(negedge clk);
    cap  = cfg_live ? model['h0014][7:0] : 8'd0;
    idle = model['h0018][6:0] < 7'(cap >> 1) ? model['h0018][6:0] : 7'(cap >> 1);
    if (cfg.fabric_en != (model['h0010][0] && cfg_live)) $fatal(1, "cfg fabric_en");
    if (cfg.credit_cap != cap) $fatal(1, "cfg credit_cap");
    if (cfg.idle_limit != idle) $fatal(1, "cfg idle_limit %0d expected %0d", cfg.idle_limit, idle);
    if (cfg.idle_ret_time != model['h001C][15:0]) $fatal(1, "cfg idle_ret_time");
    if (cfg.credit_hold_time != model['h0020][15:0]) $fatal(1, "cfg credit_hold_time");
    if (cfg.thresh_shift != model['h0024][3:0]) $fatal(1, "cfg thresh_shift");
    if (cfg.resync_interval != (model['h0028][7:0] == 0 ? 8'd1 : model['h0028][7:0])) begin
      $fatal(1, "cfg resync_interval");
    end
    for (int c = 0; c < 3; c++) begin
      logic [7:0] wa;
      logic [7:0] wc;
      wa = model['h002C][c*8+:8];
      wc = model['h0030][c*8+:8];
      if (cfg.alloc_weight[c] != (wa == 0 ? 8'd1 : wa)) $fatal(1, "cfg alloc_weight %0d", c);
      if (cfg.credit_weight[c] != (wc == 0 ? 8'd1 : wc)) $fatal(1, "cfg credit_weight %0d", c);
    end
    if (cfg.port_en_in != {model['h0044], model['h0040]}) $fatal(1, "cfg port_en_in");
    if (cfg.port_en_out != {model['h004C], model['h0048]}) $fatal(1, "cfg port_en_out");
    if (share != model['h0038][7:0]) $fatal(1, "credit share %0d expected %0d", share, model['h0038][7:0]);
    checks++;
  endtask

  // Event stimulus: clear, or one event, or random fill
  task automatic clear_events();
    in_ev = '0;
    eg_ev = '0;
    cp_ev = '0;
    om_ev = '0;
  endtask

  // Set one event by number and index with a count
  task automatic set_event(input int ev, input int idx, input int count = 1);
    case (ev)
      0: in_ev[idx].rx_cell = 1'b1;
      1: in_ev[idx].bad_dst = 1'b1;
      2: in_ev[idx].bad_cls = 1'b1;
      3: in_ev[idx].malformed = 1'b1;
      4: in_ev[idx].thr_drop = 1'b1;
      5: in_ev[idx].full_drop = 1'b1;
      6: in_ev[idx].hdr_drop = 1'b1;
      7: in_ev[idx].q_mismatch = 1'b1;
      8: in_ev[idx].ecc_corr = 1'b1;
      9: in_ev[idx].ecc_uncorr = 1'b1;
      10: in_ev[idx].void_sent = 1'b1;
      11: in_ev[idx].plane_err = 1'b1;
      12: in_ev[idx].fatal = 1'b1;
      16: eg_ev[idx].tx_cell = 1'b1;
      17: eg_ev[idx].seq_gap = 1'b1;
      18: eg_ev[idx].seq_repeat = 1'b1;
      19: eg_ev[idx].err_marked = 1'b1;
      20: eg_ev[idx].hdr_drop = 1'b1;
      21: om_ev[idx].plane_err = 4'(count);
      22: om_ev[idx].fatal = 1'b1;
      24: cp_ev[idx].ecc_corr = 1'b1;
      25: cp_ev[idx].ecc_uncorr = 1'b1;
      26: cp_ev[idx].hdr_drop = 1'b1;
      27: om_ev[idx].ecc_corr = 4'(count);
      28: om_ev[idx].ecc_uncorr = 4'(count);
      29: om_ev[idx].hdr_drop = 4'(count);
      30: om_ev[idx].void_drop = 4'(count);
      31: om_ev[idx].q_mismatch = 4'(count);
      default: $fatal(1, "no event %0d", ev);
    endcase
  endtask

  function automatic bit event_exists(input int ev);
    return !(ev inside {[13 : 15], 23});
  endfunction

  function automatic int index_limit(input int ev);
    if (ev inside {21, 22, [27 : 31]}) return K;
    if (ev inside {[24 : 26]}) return CP;
    return P;
  endfunction

  function automatic int int_bit(input int ev);
    case (ev)
      9, 25, 28: return 0;
      6, 20, 26, 29: return 1;
      7, 31: return 2;
      11, 21: return 3;
      17: return 4;
      18: return 5;
      12, 22: return 6;
      1, 2, 3: return 7;
      4, 5: return 8;
      default: return -1;
    endcase
  endfunction

  function automatic bit is_error(input int ev);
    return int_bit(ev) >= 0 && !(ev inside {[1 : 5]});
  endfunction

  // Count what the statistics block sees on every clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int idx = 0; idx < P; idx++) begin
        stat_model[idx][0] += 64'(in_ev[idx].rx_cell);
        stat_model[idx][1] += 64'(in_ev[idx].bad_dst);
        stat_model[idx][2] += 64'(in_ev[idx].bad_cls);
        stat_model[idx][3] += 64'(in_ev[idx].malformed);
        stat_model[idx][4] += 64'(in_ev[idx].thr_drop);
        stat_model[idx][5] += 64'(in_ev[idx].full_drop);
        stat_model[idx][6] += 64'(in_ev[idx].hdr_drop);
        stat_model[idx][7] += 64'(in_ev[idx].q_mismatch);
        stat_model[idx][8] += 64'(in_ev[idx].ecc_corr);
        stat_model[idx][9] += 64'(in_ev[idx].ecc_uncorr);
        stat_model[idx][10] += 64'(in_ev[idx].void_sent);
        stat_model[idx][11] += 64'(in_ev[idx].plane_err);
        stat_model[idx][12] += 64'(in_ev[idx].fatal);
        stat_model[idx][16] += 64'(eg_ev[idx].tx_cell);
        stat_model[idx][17] += 64'(eg_ev[idx].seq_gap);
        stat_model[idx][18] += 64'(eg_ev[idx].seq_repeat);
        stat_model[idx][19] += 64'(eg_ev[idx].err_marked);
        stat_model[idx][20] += 64'(eg_ev[idx].hdr_drop);
      end
      for (int idx = 0; idx < CP; idx++) begin
        stat_model[idx][24] += 64'(cp_ev[idx].ecc_corr);
        stat_model[idx][25] += 64'(cp_ev[idx].ecc_uncorr);
        stat_model[idx][26] += 64'(cp_ev[idx].hdr_drop);
      end
      for (int idx = 0; idx < K; idx++) begin
        stat_model[idx][21] += 64'(om_ev[idx].plane_err);
        stat_model[idx][22] += 64'(om_ev[idx].fatal);
        stat_model[idx][27] += 64'(om_ev[idx].ecc_corr);
        stat_model[idx][28] += 64'(om_ev[idx].ecc_uncorr);
        stat_model[idx][29] += 64'(om_ev[idx].hdr_drop);
        stat_model[idx][30] += 64'(om_ev[idx].void_drop);
        stat_model[idx][31] += 64'(om_ev[idx].q_mismatch);
      end
    end
  end

  // Read one counter; the result lies between the counts at start and end
  task automatic stat_check(input int idx, input int ev);
    logic [31:0] rdata;
    bit err;
    int waits;
    longint unsigned low;
    longint unsigned high;
    logic [15:0] addr;
    addr = 16'(STAT_BASE + (idx * NUM_EV + ev) * 4);
    low  = stat_model[idx][ev];
    apb(0, addr, '0, '0, rdata, err, waits);
    high = stat_model[idx][ev];
    if (err) $fatal(1, "stat read %0d/%0d: pslverr", idx, ev);
    if (waits > 8) $fatal(1, "stat read %0d/%0d: %0d wait states", idx, ev, waits);
    if (waits > max_stat_waits) max_stat_waits = waits;
    if (longint'(rdata) < (low & 32'hFFFFFFFF) || longint'(rdata) > (high & 32'hFFFFFFFF)) begin
      $fatal(1, "stat %0d/%0d: %0d outside %0d..%0d", idx, ev, rdata, low, high);
    end
    checks++;
  endtask

  task automatic random_events(input int pct, input bit all_on);
    clear_events();
    for (int ev = 0; ev < NUM_EV; ev++) begin
      if (!event_exists(ev)) continue;
      for (int idx = 0; idx < index_limit(ev); idx++) begin
        if (all_on || $urandom_range(99) < pct) begin
          set_event(ev, idx, all_on ? 8 : $urandom_range(8, 1));
        end
      end
    end
  endtask

  // Expected first error among a set of simultaneous events
  task automatic fire_and_check_errors(input int num);
    int evs[$];
    int idxs[$];
    int cnts[$];
    int best_ev;
    int best_idx;
    longint unsigned total;
    clear_events();
    best_ev = 99;
    best_idx = 99;
    total = 0;
    for (int n = 0; n < num; n++) begin
      int ev;
      int idx;
      int cnt;
      do ev = $urandom_range(31); while (!is_error(ev));
      idx = $urandom_range(index_limit(ev) - 1);
      cnt = $urandom_range(3, 1);
      set_event(ev, idx, cnt);
    end
    // Recount from the vectors so repeated picks count once
    for (int ev = 0; ev < NUM_EV; ev++) begin
      if (!is_error(ev)) continue;
      for (int idx = 0; idx < index_limit(ev); idx++) begin
        int v;
        v = event_value(ev, idx);
        if (v != 0) begin
          total += v;
          if (ev < best_ev || (ev == best_ev && idx < best_idx)) begin
            best_ev  = ev;
            best_idx = idx;
          end
        end
      end
    end
    @(negedge clk);
    clear_events();
    repeat (6) @(negedge clk);
    read_expect('h0090, {10'd0, 6'(best_idx), 3'd0, 5'(best_ev), 7'd0, 1'b1});
    read_expect('h0094, 32'(total));
  endtask

  function automatic int event_value(input int ev, input int idx);
    case (ev)
      6: return in_ev[idx].hdr_drop;
      7: return in_ev[idx].q_mismatch;
      9: return in_ev[idx].ecc_uncorr;
      11: return in_ev[idx].plane_err;
      12: return in_ev[idx].fatal;
      17: return eg_ev[idx].seq_gap;
      18: return eg_ev[idx].seq_repeat;
      20: return eg_ev[idx].hdr_drop;
      21: return om_ev[idx].plane_err;
      22: return om_ev[idx].fatal;
      25: return cp_ev[idx].ecc_uncorr;
      26: return cp_ev[idx].hdr_drop;
      28: return om_ev[idx].ecc_uncorr;
      29: return om_ev[idx].hdr_drop;
      31: return om_ev[idx].q_mismatch;
      default: return 0;
    endcase
  endfunction

  task automatic clear_errors();
    write_expect('h0098, 32'h1, 4'h1, 0);
    write_expect('h0080, 32'h1FF, 4'hF, 0);
    model['h0080] = 0;
    read_expect('h0090, 0);
    read_expect('h0094, 0);
    read_expect('h0080, 0);
  endtask

  // Write with one event pulse placed a given number of cycles before the
  // end of the first access-phase cycle
  task automatic write_with_pulse(input logic [15:0] addr, input logic [31:0] data, input int ev,
                                  input int idx, input int lead);
    int start;
    int waits;
    start = 4;
    for (int t = 0; t <= start + 1; t++) begin
      @(negedge clk);
      if (t == start + 1 - lead) set_event(ev, idx, 1);
      else if (t == start + 2 - lead) clear_events();
      if (t == start) begin
        psel   = 1'b1;
        pwrite = 1'b1;
        paddr  = addr;
        pwdata = data;
        pstrb  = 4'hF;
      end
      if (t == start + 1) penable = 1'b1;
    end
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      if (++waits > 4) $fatal(1, "write %h did not complete", addr);
    end
    if (pslverr) $fatal(1, "write %h refused", addr);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    clear_events();
    repeat (8) @(negedge clk);
  endtask

  initial begin
    int waits;

    void'($urandom(4242));
    build_table();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    clear_events();
    max_stat_waits = 0;
    rst_n = 1'b0;

    // Access held across the end of reset
    $display("tb_regs: access across reset");
    repeat (3) @(negedge clk);
    psel  = 1'b1;
    paddr = 16'h0000;
    @(negedge clk);
    penable = 1'b1;
    repeat (4) begin
      @(posedge clk);
      if (pready) $fatal(1, "pready high in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      if (++waits > 4) $fatal(1, "access after reset did not complete");
    end
    if (prdata != 32'h4D534643 || pslverr) $fatal(1, "access after reset returned %h", prdata);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // Access that starts in the first cycle after reset
    $display("tb_regs: access in the first cycle after reset");
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    psel   = 1'b1;
    paddr  = 16'h0004;
    pwrite = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    if (pready) $fatal(1, "no wait state in the first access");
    @(posedge clk);
    if (!pready || prdata != 32'h00010000 || pslverr) $fatal(1, "first access after reset failed");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    foreach (stat_model[i, j]) stat_model[i][j] = 0;

    $display("tb_regs: reset values");
    check_all_regs();
    check_cfg();

    $display("tb_regs: random writes with byte strobes");
    repeat (400) begin
      int i;
      logic [31:0] data;
      logic [3:0] strb;
      bit refused;
      do i = $urandom_range(regs.size() - 1); while (regs[i].addr inside {'h0080, 'h0088, 'h0098});
      data = $urandom();
      if ($urandom_range(3) == 0) data = {24'($urandom()), 8'($urandom_range(130))};
      strb = 4'($urandom());
      refused = model_write(regs[i].addr, data, strb);
      write_expect(regs[i].addr, data, strb, refused);
      read_expect(regs[i].addr, regs[i].readable ? model[regs[i].addr] : 32'h0);
      if ($urandom_range(9) == 0) check_cfg();
    end
    check_all_regs();
    check_cfg();

    $display("tb_regs: credit cap limits");
    write_expect('h0014, 0, 4'h1, 1);
    write_expect('h0014, 129, 4'h1, 1);
    write_expect('h0014, 255, 4'hF, 1);
    write_expect('h0014, 32'hFFFF_FF00, 4'hE, model['h0014][7:0] == 0);
    void'(model_write('h0014, 1, 4'h1));
    write_expect('h0014, 1, 4'h1, 0);
    read_expect('h0014, 1);
    check_cfg();
    void'(model_write('h0014, 128, 4'h1));
    write_expect('h0014, 128, 4'h1, 0);
    void'(model_write('h0018, 100, 4'h1));
    write_expect('h0018, 100, 4'h1, 0);
    check_cfg();

    $display("tb_regs: credit share field");
    void'(model_write('h0038, 0, 4'hF));
    write_expect('h0038, 0, 4'hF, 0);
    read_expect('h0038, 0);
    check_cfg();
    void'(model_write('h0038, 32'hFFFF_FFFF, 4'hF));
    write_expect('h0038, 32'hFFFF_FFFF, 4'hF, 0);
    read_expect('h0038, 32'hFF);
    check_cfg();
    void'(model_write('h0038, 32'h0000_1203, 4'h2));
    write_expect('h0038, 32'h0000_1203, 4'h2, 0);
    read_expect('h0038, 32'hFF);
    void'(model_write('h0038, 32'h0000_1203, 4'h1));
    write_expect('h0038, 32'h0000_1203, 4'h1, 0);
    read_expect('h0038, 32'h03);
    check_cfg();

    $display("tb_regs: unmapped and read-only addresses");
    foreach (regs[i]) begin
      if (!regs[i].writable) write_expect(regs[i].addr, $urandom(), 4'hF, 1);
    end
    begin
      logic [15:0] bad[] = '{
          16'h0034,
          16'h0050,
          16'h008C,
          16'h009C,
          16'h0100,
          16'h0FFC,
          16'h3000,
          16'hFFFC,
          16'h0011,
          16'h1002,
          16'h2FFE
      };
      foreach (bad[i]) begin
        read_expect(bad[i], 0, 1);
        write_expect(bad[i], $urandom(), 4'hF, 1);
      end
      write_expect(16'h1000, 1, 4'hF, 1);
      write_expect(16'h2FFC, 1, 4'hF, 1);
    end
    check_all_regs();

    $display("tb_regs: interrupt test, enable and clear");
    for (int b = 0; b < 9; b++) begin
      write_expect('h0084, 32'(1) << b, 4'h3, 0);
      model['h0084] = 32'(1) << b;
      write_expect('h0088, 32'(1) << b, 4'h3, 0);
      read_expect('h0080, 32'(1) << b);
      if (!irq) $fatal(1, "irq low with status bit %0d enabled", b);
      write_expect('h0084, 0, 4'h3, 0);
      model['h0084] = 0;
      if (irq) $fatal(1, "irq high with nothing enabled");
      write_expect('h0080, 32'(1) << b, b < 8 ? 4'h2 : 4'h1, 0);
      read_expect('h0080, 32'(1) << b);
      write_expect('h0080, 32'(1) << b, 4'h3, 0);
      read_expect('h0080, 0);
    end

    $display("tb_regs: every event sets its status bit and error log");
    for (int ev = 0; ev < NUM_EV; ev++) begin
      int idx;
      int bit_num;
      if (!event_exists(ev)) continue;
      idx = $urandom_range(index_limit(ev) - 1);
      bit_num = int_bit(ev);
      @(negedge clk);
      set_event(ev, idx, 2);
      @(negedge clk);
      clear_events();
      repeat (6) @(negedge clk);
      read_expect('h0080, bit_num >= 0 ? 32'(1) << bit_num : 0);
      if (is_error(ev)) begin
        read_expect('h0090, {10'd0, 6'(idx), 3'd0, 5'(ev), 7'd0, 1'b1});
        read_expect('h0094, ev inside {21, 28, 29, 31} ? 2 : 1);
      end else begin
        read_expect('h0090, 0);
        read_expect('h0094, 0);
      end
      clear_errors();
    end

    $display("tb_regs: simultaneous errors, lowest event then lowest index");
    repeat (40) begin
      fire_and_check_errors($urandom_range(12, 2));
      clear_errors();
    end

    $display("tb_regs: clear races a steady event");
    @(negedge clk);
    eg_ev[5].seq_gap = 1'b1;
    repeat (8) @(negedge clk);
    write_expect('h0080, 32'h10, 4'h1, 0);
    read_expect('h0080, 32'h10);
    write_expect('h0098, 32'h1, 4'h1, 0);
    read_expect('h0090, {10'd0, 6'd5, 3'd0, 5'd17, 7'd0, 1'b1});
    @(negedge clk);
    clear_events();
    repeat (6) @(negedge clk);
    clear_errors();

    $display("tb_regs: clear in the same cycle as an event");
    write_with_pulse('h0080, 32'h10, 17, 9, 1);
    read_expect('h0080, 32'h10);
    clear_errors();
    write_with_pulse('h0098, 32'h1, 17, 9, 3);
    read_expect('h0094, 1);
    read_expect('h0090, {10'd0, 6'd9, 3'd0, 5'd17, 7'd0, 1'b1});
    clear_errors();

    $display("tb_regs: statistics under random events on every port");
    for (int round = 0; round < 30; round++) begin
      fork
        begin
          repeat (200) begin
            @(negedge clk);
            random_events(round % 3 == 0 ? 60 : 10, $urandom_range(9) == 0);
          end
          @(negedge clk);
          clear_events();
        end
        begin
          repeat (20) begin
            int ev;
            do ev = $urandom_range(31); while (!event_exists(ev));
            stat_check($urandom_range(index_limit(ev) - 1), ev);
          end
        end
      join
    end
    @(negedge clk);
    clear_events();
    repeat (4) @(negedge clk);

    $display("tb_regs: reading every counter");
    for (int idx = 0; idx < 64; idx++) begin
      for (int ev = 0; ev < NUM_EV; ev++) begin
        stat_check(idx, ev);
      end
    end
    for (int idx = 0; idx < 64; idx++) begin
      for (int ev = 0; ev < NUM_EV; ev++) begin
        if (event_exists(ev) && idx < index_limit(ev) && stat_model[idx][ev] == 0) begin
          $fatal(1, "counter %0d/%0d never counted", idx, ev);
        end
      end
    end

    $display("tb_regs: statistics read during the sweep after reset");
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    foreach (stat_model[i, j]) stat_model[i][j] = 0;
    fork
      begin
        repeat (100) begin
          @(negedge clk);
          random_events(30, 0);
        end
        @(negedge clk);
        clear_events();
      end
      begin
        for (int idx = 63; idx >= 48; idx--) stat_check(idx, idx % 13);
      end
    join
    for (int idx = 0; idx < 64; idx++) stat_check(idx, 0);

    $display("tb_regs: max statistics wait states %0d", max_stat_waits);
    if (pslverr_checks == 0) $fatal(1, "pslverr was never checked");
    $display("tb_regs: pslverr checked in %0d cycles", pslverr_checks);
    $display("PASS tb_regs: %0d checks", checks);
    $finish;
  end

endmodule
