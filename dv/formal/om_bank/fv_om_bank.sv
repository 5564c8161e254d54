// Bank allocator proof harness

module fv_om_bank
  import msf_pkg::*;
#(
    parameter int unsigned ROWS   = CFG_PROOF.om_bank_rows,
    parameter int unsigned CAP    = CFG_PROOF.credit_cap_max,
    parameter int unsigned PLAN_W = $clog2(CAP + CFG_PROOF.m + 16)
) (
    input logic                        clk_i,
    // Free choices of the environment, used at slot ends
    input logic [CFG_PROOF.m-1:0]      arr_wr_i,
    input logic [CFG_PROOF.m-1:0]      arr_out_i,
    input logic [CFG_PROOF.n-1:0]      credit_i,
    input logic [CFG_PROOF.n-1:0]      read_i,
    input logic [CFG_PROOF.n-1:0][1:0] read_bank_i
);

  localparam cfg_t CFG = '{
      n: CFG_PROOF.n,
      k: CFG_PROOF.k,
      m: CFG_PROOF.m,
      ibuf_cells: CFG_PROOF.ibuf_cells,
      vomq_depth: CFG_PROOF.vomq_depth,
      om_banks: CFG_PROOF.om_banks,
      om_bank_rows: ROWS,
      credit_cap_max: CAP,
      eg_fifo_cells: CFG_PROOF.eg_fifo_cells,
      slot_w: CFG_PROOF.slot_w
  };
  localparam int unsigned LANES = CFG.m;
  localparam int unsigned OUTS = CFG.n;
  localparam int unsigned BANKS = CFG.om_banks;
  localparam int unsigned CNT_W = 5;
  localparam int unsigned EARLIEST = 4;
  localparam int unsigned RETURN_SLOTS = 2;

  typedef logic [PLAN_W-1:0] plan_t;

  // Reset for the first cycles, then a free-running time base
  logic rst_n;
  tb_t  tb;

  fv_timebase u_timebase (
      .clk_i  (clk_i),
      .start_i('0),
      .rst_no (rst_n),
      .tb_o   (tb)
  );

  logic slot_end;
  assign slot_end = rst_n && tb.ph;

  // Credits per output: outstanding and unused
  logic [OUTS-1:0][CNT_W-1:0] outstanding_q;
  logic [OUTS-1:0][CNT_W-1:0] tokens_q;
  plan_t [OUTS-1:0] ahead_q;

  // Credits of read cells on their way back to the credit scheduler
  logic [RETURN_SLOTS-1:0][OUTS-1:0] returning_q;

  // Cells held per output and bank, and rows used per bank
  logic [OUTS-1:0][BANKS-1:0][1:0] landing_q;
  logic [OUTS-1:0][BANKS-1:0][CNT_W-1:0] held_q;
  logic [BANKS-1:0][CNT_W-1:0] used_q;

  // Arrivals of the slot, gated by tokens
  logic [LANES-1:0] wr;
  logic [LANES-1:0] rank;
  plan_t [LANES-1:0] plan;

  always_comb begin
    wr[0] = arr_wr_i[0] && tokens_q[arr_out_i[0]] != '0;
    wr[1] = arr_wr_i[1] && (tokens_q[arr_out_i[1]] > CNT_W'(wr[0] && arr_out_i[0] == arr_out_i[1]));
    rank[0] = 1'b0;
    rank[1] = wr[0] && arr_out_i[0] == arr_out_i[1];
    for (int a = 0; a < LANES; a++) begin
      plan[a] = tb.slot[PLAN_W-1:0] + plan_t'(EARLIEST) + ahead_q[arr_out_i[a]] + plan_t'(rank[a]);
    end
  end

  // Lane state through the allocator
  logic [LANES-1:0] s1_wr_q;
  logic [LANES-1:0] s1_out_q;
  plan_t [LANES-1:0] s1_plan_q;
  logic [LANES-1:0] s2_out_q;

  logic [LANES-1:0] pick_wr;
  logic [LANES-1:0] pick_ok;
  logic [LANES-1:0][1:0] pick_bank;
  logic [LANES-1:0][BANKS-1:0] pick_sel;
  logic [LANES-1:0] pick_second;
  logic [LANES-1:0] pick_clash;
  plan_t [LANES-1:0] pick_plan;
  logic [BANKS-1:0] pick_first_mask;
  logic [BANKS-1:0] pick_second_mask;
  logic [BANKS-1:0] second_mask_q;
  logic [LANES-1:0][BANKS-1:0] busy;
  logic [BANKS-1:0] write_busy;
  logic [BANKS-1:0] read_free;
  plan_t [LANES-1:0] lead;

  always_comb begin
    for (int a = 0; a < LANES; a++) lead[a] = ahead_q[arr_out_i[a]] + plan_t'(rank[a]);
  end

  msf_om_resv #(
      .CFG       (CFG),
      .PLAN_W    (PLAN_W),
      .FIRST_BANK(0),
      .NUM_BANKS (BANKS)
  ) u_resv (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tb_i         (tb),
      .lead_i       (lead),
      .pick_vld_i   (pick_wr & pick_ok),
      .pick_sel_i   (pick_sel),
      .pick_second_i(pick_second),
      .pick_plan_i  (pick_plan),
      .busy_o       (busy),
      .write_busy_o (write_busy)
  );

  msf_om_alloc #(
      .CFG   (CFG),
      .PLAN_W(PLAN_W),
      .ROWS  (ROWS)
  ) u_alloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .tb_i              (tb),
      .arr_wr_i          (s1_wr_q),
      .arr_plan_i        (s1_plan_q),
      .busy_i            (busy),
      .write_busy_i      (write_busy),
      .read_free_i       (read_free),
      .pick_wr_o         (pick_wr),
      .pick_ok_o         (pick_ok),
      .pick_bank_o       (pick_bank),
      .pick_sel_o        (pick_sel),
      .pick_second_o     (pick_second),
      .pick_clash_o      (pick_clash),
      .pick_plan_o       (pick_plan),
      .pick_first_mask_o (pick_first_mask),
      .pick_second_mask_o(pick_second_mask),
      .row_pop_o         ()
  );

  // Reads: any held cell, at most one per output and one per bank in a slot
  logic [OUTS-1:0] rd;

  always_comb begin
    rd[0] = read_i[0] && held_q[0][read_bank_i[0]] != '0;
    rd[1] = read_i[1] && held_q[1][read_bank_i[1]] != '0 &&
        !(rd[0] && read_bank_i[0] == read_bank_i[1]);
    read_free = '0;
    for (int d = 0; d < OUTS; d++) begin
      if (slot_end && rd[d]) read_free[read_bank_i[d]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      tokens_q      <= '0;
      ahead_q       <= '0;
      held_q        <= '0;
      used_q        <= '0;
      s1_wr_q       <= '0;
      s1_out_q      <= '0;
      s1_plan_q     <= '0;
      s2_out_q      <= '0;
      second_mask_q <= '0;
      returning_q   <= '0;
      landing_q     <= '0;
    end else if (slot_end) begin
      logic [OUTS-1:0][CNT_W-1:0] outstanding;
      logic [OUTS-1:0][CNT_W-1:0] tokens;
      logic [OUTS-1:0][BANKS-1:0][CNT_W-1:0] held;
      logic [BANKS-1:0][CNT_W-1:0] used;
      outstanding = outstanding_q;
      tokens = tokens_q;
      held = held_q;
      used = used_q;

      // Arrivals spend tokens and get plans
      for (int a = 0; a < LANES; a++) begin
        if (wr[a]) tokens[arr_out_i[a]] = tokens[arr_out_i[a]] - 1'b1;
      end
      for (int d = 0; d < OUTS; d++) begin
        logic [1:0] count;
        count = 2'(wr[0] && arr_out_i[0] == d) + 2'(wr[1] && arr_out_i[1] == d);
        ahead_q[d] <= (ahead_q[d] + plan_t'(count) == '0) ? '0 :
            ahead_q[d] + plan_t'(count) - plan_t'(1);
      end
      s1_wr_q   <= wr;
      s1_out_q  <= arr_out_i;
      s1_plan_q <= plan;
      s2_out_q  <= s1_out_q;

      // Picks become readable a slot later, once they are written
      for (int d = 0; d < OUTS; d++) begin
        for (int b = 0; b < BANKS; b++) begin
          held[d][b] = held[d][b] + CNT_W'(landing_q[d][b]);
          landing_q[d][b] <= 2'(pick_wr[0] && pick_ok[0] && s2_out_q[0] == d && pick_bank[0] == b)
              + 2'(pick_wr[1] && pick_ok[1] && s2_out_q[1] == d && pick_bank[1] == b);
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        if (pick_first_mask[b]) used[b] = used[b] + 1'b1;
      end
      second_mask_q <= pick_second_mask;

      // Reads free a row at once and their credit a little later
      for (int d = 0; d < OUTS; d++) begin
        if (rd[d]) begin
          held[d][read_bank_i[d]] = held[d][read_bank_i[d]] - 1'b1;
          used[read_bank_i[d]] = used[read_bank_i[d]] - 1'b1;
        end
        if (returning_q[RETURN_SLOTS-1][d]) outstanding[d] = outstanding[d] - 1'b1;
      end
      returning_q <= {returning_q[RETURN_SLOTS-2:0], rd};

      // At most one new credit per output and slot, never beyond the cap
      for (int d = 0; d < OUTS; d++) begin
        if (credit_i[d] && outstanding[d] < CNT_W'(CAP)) begin
          outstanding[d] = outstanding[d] + 1'b1;
          tokens[d] = tokens[d] + 1'b1;
        end
      end

      outstanding_q <= outstanding;
      tokens_q      <= tokens;
      held_q        <= held;
      used_q        <= used;
    end else begin
      // Second writes take their row in phase 0 of the write slot
      for (int b = 0; b < BANKS; b++) begin
        if (second_mask_q[b]) used_q[b] <= used_q[b] + 1'b1;
      end
      second_mask_q <= '0;
    end
  end

  // Every arrival finds a bank
  always_ff @(posedge clk_i) begin
    if (slot_end) begin
      for (int a = 0; a < LANES; a++) begin
        if (pick_wr[a]) assert (pick_ok[a]);
      end
    end
  end

  // A write can be left only a bank that another read of its slot holds
  always_ff @(posedge clk_i) begin
    if (slot_end) cover (pick_wr[0] && pick_ok[0] && pick_clash[0]);
  end

  // The environment keeps the credit invariant and never overfills a bank
  always_comb begin
    if (rst_n) begin
      for (int b = 0; b < BANKS; b++) assert (used_q[b] <= CNT_W'(ROWS));
      for (int d = 0; d < OUTS; d++) assert (outstanding_q[d] <= CNT_W'(CAP));
      for (int d = 0; d < OUTS; d++) assert (32'(ahead_q[d]) + EARLIEST + LANES + 2 < 2 ** PLAN_W);
    end
  end

endmodule
