// Output module write-bank allocator

module msf_om_alloc
  import msf_pkg::*;
#(
    parameter cfg_t CFG = CFG_64,
    parameter int unsigned PLAN_W = 8,
    parameter  int unsigned ROWS   = CFG.om_bank_rows > (CFG.n * CFG.credit_cap_max + CFG.om_banks - 2 * CFG.m + 1) /
        (CFG.om_banks - CFG.m + 1) ? CFG.om_bank_rows :
        (CFG.n * CFG.credit_cap_max + CFG.om_banks - 2 * CFG.m + 1) / (CFG.om_banks - CFG.m + 1),
    localparam int unsigned LANES = CFG.m,
    localparam int unsigned BANKS = CFG.om_banks,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned FREE_W = $clog2(ROWS + 1),
    localparam int unsigned HALF = (LANES + 1) / 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  tb_t                          tb_i,
    // Arrivals of slot A, held through slot A + 1
    input  logic [LANES-1:0]             arr_wr_i,
    input  logic [LANES-1:0][PLAN_W-1:0] arr_plan_i,
    // Reserved banks of each plan and of the write slot, in phase 0 of slot A + 1
    input  logic [LANES-1:0][ BANKS-1:0] busy_i,
    input  logic [BANKS-1:0]             write_busy_i,
    // Rows freed by the reads of the slot, valid in phase 1
    input  logic [BANKS-1:0]             read_free_i,
    // Picks, valid from phase 1 of slot A + 2 through phase 0 of slot A + 3
    output logic [LANES-1:0]             pick_wr_o,
    output logic [LANES-1:0]             pick_ok_o,
    output logic [LANES-1:0][BANK_W-1:0] pick_bank_o,
    output logic [LANES-1:0][ BANKS-1:0] pick_sel_o,
    output logic [LANES-1:0]             pick_second_o,
    output logic [LANES-1:0]             pick_clash_o,
    output logic [LANES-1:0][PLAN_W-1:0] pick_plan_o,
    output logic [BANKS-1:0]             pick_first_mask_o,
    output logic [BANKS-1:0]             pick_second_mask_o,
    // Rows to pop, first writes in phase 1 of slot A + 2, second writes in
    // phase 0 of slot A + 3
    output logic [BANKS-1:0]             row_pop_o
);

  typedef logic [BANKS-1:0] mask_t;
  typedef logic [PLAN_W-1:0] plan_t;
  typedef logic [FREE_W-1:0] free_t;

  logic                         slot_end;
  logic                         phase0;
  plan_t                        slot_now;
  plan_t                        write_slot;

  // Free rows per bank, less every pick already counted
  free_t [BANKS-1:0]            free_q;

  // Lookup stage, phase 0 of slot A + 1
  logic  [LANES-1:0]            lk_wr_q;
  mask_t [LANES-1:0]            lk_busy_q;
  mask_t                        lk_ws_q;
  mask_t [      3:0]            lk_room_q;
  logic  [LANES-1:0][LANES-1:0] lk_eq_q;
  logic  [LANES-1:0][LANES-1:0] lk_xeq_q;
  logic  [LANES-1:0]            lk_xws_q;
  plan_t [LANES-1:0]            lk_plan_q;
  logic  [BANKS-1:0][BANKS-1:0] precede_q;

  // First half of the chain
  logic  [LANES-1:0]            c1_wr_q;
  logic  [LANES-1:0]            c1_ok_q;
  logic  [LANES-1:0]            c1_second_q;
  logic  [LANES-1:0]            c1_clash_q;
  mask_t [LANES-1:0]            c1_sel_q;
  mask_t [LANES-1:0]            c1_busy_q;
  mask_t                        c1_w1_q;
  mask_t                        c1_w1_last_q;
  mask_t                        c1_w2_q;
  mask_t                        c1_has1_q;
  mask_t                        c1_has2_q;
  mask_t                        c1_ws_q;
  logic  [LANES-1:0][LANES-1:0] c1_eq_q;
  plan_t [LANES-1:0]            c1_plan_q;

  // Picks
  logic  [LANES-1:0]            pk_wr_q;
  logic  [LANES-1:0]            pk_ok_q;
  logic  [LANES-1:0]            pk_clash_q;
  mask_t [LANES-1:0]            pk_sel_q;
  logic  [LANES-1:0]            pk_second_q;
  mask_t                        pk_w1_q;
  mask_t                        pk_w2_q;
  plan_t [LANES-1:0]            pk_plan_q;

  assign slot_end   = tb_i.ph;
  assign phase0     = !tb_i.ph;
  assign slot_now   = tb_i.slot[PLAN_W-1:0];
  assign write_slot = slot_now + plan_t'(2);

  // Compare plans with the lanes before and with the picks not yet reserved
  logic [LANES-1:0][LANES-1:0] lk_eq_d;
  logic [LANES-1:0][LANES-1:0] lk_xeq_d;
  logic [LANES-1:0] lk_xws_d;
  logic [BANKS-1:0][BANKS-1:0] precede_d;

  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      lk_xws_d[a] = c1_wr_q[a] && (c1_plan_q[a] == write_slot);
      for (int o = 0; o < LANES; o++) begin
        lk_eq_d[a][o]  = (o < a) && arr_wr_i[o] && (arr_plan_i[o] == arr_plan_i[a]);
        lk_xeq_d[a][o] = c1_wr_q[o] && (c1_plan_q[o] == arr_plan_i[a]);
      end
    end
  end

  // Rank banks by free rows, ties to the lower index
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int o = 0; o < BANKS; o++) begin
        precede_d[b][o] = (free_q[b] > free_q[o]) || ((free_q[b] == free_q[o]) && (b < o));
      end
    end
  end

  // Compare the free rows with every count the chain may need
  mask_t [3:0] room_d;

  always_comb begin
    for (int n = 0; n < 4; n++) begin
      for (int b = 0; b < BANKS; b++) begin
        room_d[n][b] = 32'(free_q[b]) > n;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_wr_q   <= '0;
      lk_busy_q <= '0;
      lk_ws_q   <= '0;
      lk_room_q <= '0;
      lk_eq_q   <= '0;
      lk_xeq_q  <= '0;
      lk_xws_q  <= '0;
      lk_plan_q <= '0;
      precede_q <= '0;
    end else if (phase0) begin
      lk_wr_q   <= arr_wr_i;
      lk_busy_q <= busy_i;
      lk_ws_q   <= write_busy_i;
      lk_room_q <= room_d;
      lk_eq_q   <= lk_eq_d;
      lk_xeq_q  <= lk_xeq_d;
      lk_xws_q  <= lk_xws_d;
      lk_plan_q <= arr_plan_i;
      precede_q <= precede_d;
    end
  end

  // Pick the first candidate in rank order
  function automatic mask_t first_ranked(input mask_t cand,
                                         input logic [BANKS-1:0][BANKS-1:0] precede);
    mask_t sel;
    for (int b = 0; b < BANKS; b++) begin
      logic beaten;
      beaten = 1'b0;
      for (int o = 0; o < BANKS; o++) begin
        beaten |= cand[o] && precede[o][b];
      end
      sel[b] = cand[b] && !beaten;
    end
    return sel;
  endfunction

  // Block banks that are full or whose write cycles are taken
  function automatic mask_t blocked(input mask_t w1, input mask_t w2, input mask_t has1,
                                    input mask_t has2, input mask_t ws);
    return w2 | (w1 & (ws | ~has2)) | ~has1;
  endfunction

  // Prefer banks with no read in the plan's slot, else take any writable bank
  function automatic mask_t choose(input mask_t open_banks, input mask_t reserved,
                                   input logic [BANKS-1:0][BANKS-1:0] precede);
    mask_t clear;
    clear = open_banks & ~reserved;
    return (clear != '0) ? first_ranked(clear, precede) : first_ranked(open_banks, precede);
  endfunction

  // Chain, first half, in phase 1 of slot A + 1
  mask_t [LANES-1:0] c1_sel_d;
  mask_t [LANES-1:0] c1_busy_d;
  logic [LANES-1:0] c1_ok_d;
  logic [LANES-1:0] c1_second_d;
  logic [LANES-1:0] c1_clash_d;
  mask_t c1_w1_d;
  mask_t c1_w1_last_d;
  mask_t c1_w2_d;
  mask_t c1_has1_d;
  mask_t c1_has2_d;
  mask_t c1_ws_d;

  always_comb begin
    mask_t cand;
    mask_t w1;
    mask_t w2;
    mask_t ws;
    mask_t [LANES-1:0] busy;

    // Count the previous slot's picks against the free rows
    for (int b = 0; b < BANKS; b++) begin
      int unsigned need;
      need = int'(pk_w1_q[b]) + int'(pk_w2_q[b]);
      c1_has1_d[b] = lk_room_q[need][b];
      c1_has2_d[b] = lk_room_q[need+1][b];
    end

    // Add the previous slot's reservations
    ws = lk_ws_q;
    for (int a = 0; a < LANES; a++) begin
      busy[a] = lk_busy_q[a];
      for (int o = 0; o < LANES; o++) begin
        if (lk_xeq_q[a][o]) busy[a] |= pk_sel_q[o];
      end
      if (lk_xws_q[a]) ws |= pk_sel_q[a];
    end
    c1_ws_d = ws;

    w1 = '0;
    w2 = '0;
    c1_w1_last_d = '0;
    c1_sel_d = '0;
    c1_ok_d = '0;
    c1_second_d = '0;
    c1_clash_d = '0;
    for (int a = 0; a < HALF; a++) begin
      cand = lk_wr_q[a] ? ~blocked(w1, w2, c1_has1_d, c1_has2_d, ws) : '0;
      c1_sel_d[a] = choose(cand, busy[a], precede_q);
      c1_ok_d[a] = |cand;
      // The half's last lane leaves its flags and its mark on the second half to
      // the next cycle, which shortens the first half of the chain
      if (a < HALF - 1) begin
        c1_clash_d[a]  = |(c1_sel_d[a] & busy[a]);
        c1_second_d[a] = |(c1_sel_d[a] & w1);
        w2 |= c1_sel_d[a] & w1;
      end
      c1_w1_last_d = w1;
      w1 |= c1_sel_d[a];
      for (int o = a + 1; o < LANES; o++) begin
        if (lk_eq_q[o][a] && (a < HALF - 1 || o < HALF)) busy[o] |= c1_sel_d[a];
      end
    end
    c1_w1_d   = w1;
    c1_w2_d   = w2;
    c1_busy_d = busy;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_wr_q <= '0;
      c1_ok_q <= '0;
      c1_second_q <= '0;
      c1_clash_q <= '0;
      c1_sel_q <= '0;
      c1_busy_q <= '0;
      c1_w1_q <= '0;
      c1_w1_last_q <= '0;
      c1_w2_q <= '0;
      c1_has1_q <= '0;
      c1_has2_q <= '0;
      c1_ws_q <= '0;
      c1_eq_q <= '0;
      c1_plan_q <= '0;
    end else if (slot_end) begin
      c1_wr_q <= lk_wr_q;
      c1_ok_q <= c1_ok_d;
      c1_second_q <= c1_second_d;
      c1_clash_q <= c1_clash_d;
      c1_sel_q <= c1_sel_d;
      c1_busy_q <= c1_busy_d;
      c1_w1_q <= c1_w1_d;
      c1_w1_last_q <= c1_w1_last_d;
      c1_w2_q <= c1_w2_d;
      c1_has1_q <= c1_has1_d;
      c1_has2_q <= c1_has2_d;
      c1_ws_q <= c1_ws_d;
      c1_eq_q <= lk_eq_q;
      c1_plan_q <= lk_plan_q;
    end
  end

  // Chain, second half, in phase 0 of slot A + 2
  mask_t [LANES-1:0] pk_sel_d;
  logic [LANES-1:0] pk_ok_d;
  logic [LANES-1:0] pk_second_d;
  logic [LANES-1:0] pk_clash_d;
  mask_t pk_w1_d;
  mask_t pk_w2_d;

  always_comb begin
    mask_t cand;
    mask_t w1;
    mask_t w2;
    mask_t [LANES-1:0] busy;

    w1   = c1_w1_q;
    w2   = c1_w2_q | (c1_sel_q[HALF-1] & c1_w1_last_q);
    busy = c1_busy_q;
    for (int o = HALF; o < LANES; o++) begin
      if (c1_eq_q[o][HALF-1]) busy[o] |= c1_sel_q[HALF-1];
    end
    pk_sel_d            = c1_sel_q;
    pk_ok_d             = c1_ok_q;
    pk_second_d         = c1_second_q;
    pk_clash_d          = c1_clash_q;

    // Finish the flags of the first half's last lane
    pk_second_d[HALF-1] = |(c1_sel_q[HALF-1] & c1_w1_last_q);
    pk_clash_d[HALF-1]  = |(c1_sel_q[HALF-1] & c1_busy_q[HALF-1]);

    for (int a = HALF; a < LANES; a++) begin
      cand = c1_wr_q[a] ? ~blocked(w1, w2, c1_has1_q, c1_has2_q, c1_ws_q) : '0;
      pk_sel_d[a] = choose(cand, busy[a], precede_q);
      pk_ok_d[a] = |cand;
      pk_clash_d[a] = |(pk_sel_d[a] & busy[a]);
      pk_second_d[a] = |(pk_sel_d[a] & w1);
      w2 |= pk_sel_d[a] & w1;
      w1 |= pk_sel_d[a];
      for (int o = a + 1; o < LANES; o++) begin
        if (c1_eq_q[o][a]) busy[o] |= pk_sel_d[a];
      end
    end
    pk_w1_d = w1;
    pk_w2_d = w2;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pk_wr_q     <= '0;
      pk_ok_q     <= '0;
      pk_clash_q  <= '0;
      pk_sel_q    <= '0;
      pk_second_q <= '0;
      pk_w1_q     <= '0;
      pk_w2_q     <= '0;
      pk_plan_q   <= '0;
    end else if (phase0) begin
      pk_wr_q     <= c1_wr_q;
      pk_ok_q     <= pk_ok_d;
      pk_clash_q  <= pk_clash_d;
      pk_sel_q    <= pk_sel_d;
      pk_second_q <= pk_second_d;
      pk_w1_q     <= pk_w1_d;
      pk_w2_q     <= pk_w2_d;
      pk_plan_q   <= c1_plan_q;
    end
  end

  // Pop the rows of first writes, then those of second writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_pop_o <= '0;
    end else if (phase0) begin
      row_pop_o <= pk_w1_d;
    end else begin
      row_pop_o <= pk_w2_q;
    end
  end

  // Count the slot's picks and reads at its end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= {BANKS{free_t'(ROWS)}};
    end else if (slot_end) begin
      for (int b = 0; b < BANKS; b++) begin
        free_q[b] <= free_q[b] - free_t'(pk_w1_q[b]) - free_t'(pk_w2_q[b]) +
            free_t'(read_free_i[b]);
      end
    end
  end

  // Encode the picks
  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      pick_bank_o[a] = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (pk_sel_q[a][b]) pick_bank_o[a] = BANK_W'(b);
      end
    end
  end

  assign pick_wr_o          = pk_wr_q;
  assign pick_ok_o          = pk_ok_q;
  assign pick_sel_o         = pk_sel_q;
  assign pick_second_o      = pk_second_q;
  assign pick_clash_o       = pk_clash_q;
  assign pick_plan_o        = pk_plan_q;
  assign pick_first_mask_o  = pk_w1_q;
  assign pick_second_mask_o = pk_w2_q;

`ifndef SYNTHESIS
  // Every pick is a single bank
  for (genvar a = 0; a < LANES; a++) begin : g_lane_chk
    a_pick_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pk_sel_q[a]))
    else $error("msf_om_alloc: lane %0d picked several banks", a);

    a_pick_found :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pk_wr_q[a] |-> pk_ok_q[a])
    else $error("msf_om_alloc: lane %0d found no bank", a);
  end

  // A second write only lands in a bank with no planned read
  a_second_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_end |-> (c1_w2_d & c1_ws_d) == '0)
  else $error("msf_om_alloc: second write in a bank with a read");

  a_second_no_read_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase0 |-> (pk_w2_d & c1_ws_q) == '0)
  else $error("msf_om_alloc: second write in a bank with a read");

  // Rows never run out, since every bank holds at most ROWS cells
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_chk
    a_free_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_q[b]) <= ROWS)
    else $error("msf_om_alloc: bank %0d free count %0d out of range", b, free_q[b]);
  end
`endif

endmodule
