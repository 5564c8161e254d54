// Scheduler credit word receiver

module msf_isched_credit_rx
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG        = CFG_64,
    parameter  type         crd_word_t = msf_pkg::crd_word_t,
    localparam int unsigned P          = CFG.n * CFG.k,
    localparam int unsigned NV         = P * NUM_CLS,
    localparam int unsigned CRED_W     = $clog2(CFG.ibuf_cells + 1),
    localparam int unsigned K_W        = CFG.k > 1 ? $clog2(CFG.k) : 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic      [PORT_W-1:0]                          port_idx_i,
    input  tb_t                                             tb_i,
    input  logic                                            init_i,
    input  crd_word_t                                       crd_i,
    // Requested counters of the word's OM, valid in the phase 1 after the read
    output logic      [   K_W-1:0]                          req_om_o,
    input  logic      [ CFG.n-1:0][NUM_CLS-1:0][ CTR_W-1:0] req_i,
    input  logic      [ CFG.n-1:0][NUM_CLS-1:0]             req_inc_i,
    input  logic      [     P-1:0]                          idle_held_i,
    output logic      [    NV-1:0]                          open_clr_o,
    output logic      [     P-1:0]                          park_o,
    output logic                                            starved_we_o,
    output logic      [   K_W-1:0]                          starved_om_o,
    output logic      [ CFG.n-1:0]                          starved_o,
    // Granted changes of the applied copy row, for the meter
    output logic                                            change_o,
    output logic      [   K_W-1:0]                          change_om_o,
    output logic      [ CFG.n-1:0][NUM_CLS-1:0][CRED_W-1:0] change_row_o,
    // Events
    output logic                                            corr_o,
    output logic                                            err_o
);

  localparam int unsigned N = CFG.n;
  localparam int unsigned K = CFG.k;
  localparam int unsigned N_SH = $clog2(CFG.n);
  localparam logic PortEpoch = 1'b0;

  typedef logic [CTR_W-1:0] ctr_t;
  typedef logic [CRED_W-1:0] cred_t;
  typedef ctr_t [N-1:0][NUM_CLS-1:0] grant_row_t;
  typedef ctr_t [N-1:0] park_row_t;
  typedef cred_t [N-1:0][NUM_CLS-1:0] change_row_t;

  // Copies of one OM, one RAM row
  typedef struct packed {
    park_row_t  park;
    grant_row_t grant;
  } copy_row_t;

  localparam int unsigned COPY_W = $bits(copy_row_t);

  // One field as per-output values
  typedef struct packed {
    logic [CGRP_W-1:0] grp;
    logic              abs;
    logic [N-1:0]      en;
    ctr_t [N-1:0]      val;
  } field_t;

  logic [K_W-1:0] im_idx;
  assign im_idx = K_W'(port_idx_i >> N_SH);

  // Take the phase from local copies, one for the control and one per
  // output for the row flops. The copies sit in their own leaves so that
  // synthesis keeps them apart and no copy drives more than a row slice.
  logic         ph;
  logic [N-1:0] ph_row;

  msf_isched_phase u_phase (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ph_i  (tb_i.ph),
      .ph_o  (ph)
  );

  for (genvar d = 0; d < N; d++) begin : g_phase
    msf_isched_phase u_phase (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .ph_i  (tb_i.ph),
        .ph_o  (ph_row[d])
    );
  end

  // Take the copy row address from a flop, because the row is read in
  // phase 0 only
  logic [K_W-1:0] row_om_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_om_q <= '0;
    end else begin
      row_om_q <= K_W'(tb_i.slot) + im_idx + K_W'(1) - K_W'(LANE_LAT);
    end
  end

  // Register the word of this cycle
  crd_word_t           word_q;
  logic                word_vld_q;
  logic      [K_W-1:0] word_om_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q     <= '0;
      word_vld_q <= 1'b0;
      word_om_q  <= '0;
    end else begin
      word_q     <= crd_i;
      word_vld_q <= !init_i;
      word_om_q  <= K_W'(tb_i.slot) + im_idx - K_W'(LANE_LAT);
    end
  end

  // Correct and check the word
  crd_wbody_t  body;
  logic        code_corr;
  logic        code_uncorr;
  crd_inc_pl_t inc_pl;
  crd_abs_pl_t abs_pl;
  logic        grp_bad;
  logic        unused_bad;
  logic        word_ok;

  msf_secded_dec #(
      .DATA_W(PLANE_BODY_W)
  ) u_dec (
      .cw_i    ({word_q.b, ~word_q.chk_n}),
      .data_o  (body),
      .corr_o  (code_corr),
      .uncorr_o(code_uncorr)
  );

  assign inc_pl = crd_inc_pl_t'(body.payload);
  assign abs_pl = crd_abs_pl_t'(body.payload);

  always_comb begin
    if (body.abs) begin
      grp_bad    = abs_pl.f.grp == CGRP_NONE || 32'(abs_pl.f.grp) >= CGRP_NUM;
      unused_bad = abs_pl.zero != '0 || (N <= ABS_VALS && abs_pl.f.half);
    end else begin
      grp_bad = 32'(inc_pl.a.grp) >= CGRP_NUM || 32'(inc_pl.b.grp) >= CGRP_NUM;
      unused_bad = (inc_pl.a.grp == CGRP_NONE && inc_pl.a.delta != '0)
                   || (inc_pl.b.grp == CGRP_NONE && inc_pl.b.delta != '0);
      for (int unsigned d = N; d < MAX_N; d++) begin
        if (inc_pl.a.delta[d] != '0 || inc_pl.b.delta[d] != '0) begin
          unused_bad = 1'b1;
        end
      end
    end
  end

  assign word_ok = !code_uncorr && body.dst == port_idx_i && body.state != 2'd3
                   && body.epoch == PortEpoch && !grp_bad && !unused_bad;

  // Unpack the fields to per-output values
  field_t field_a;
  field_t field_b;

  always_comb begin
    field_a = '0;
    field_b = '0;
    if (body.abs) begin
      field_a.grp = abs_pl.f.grp;
      field_a.abs = 1'b1;
      for (int unsigned d = 0; d < N; d++) begin
        field_a.en[d]  = (d / ABS_VALS) == 32'(abs_pl.f.half);
        field_a.val[d] = abs_pl.f.val[d%ABS_VALS];
      end
    end else begin
      field_a.grp = inc_pl.a.grp;
      field_b.grp = inc_pl.b.grp;
      for (int unsigned d = 0; d < N; d++) begin
        field_a.en[d]  = 1'b1;
        field_a.val[d] = ctr_t'(inc_pl.a.delta[d]);
        field_b.en[d]  = 1'b1;
        field_b.val[d] = ctr_t'(inc_pl.b.delta[d]);
      end
    end
  end

  // Register the checked word
  logic               apply_q;
  logic               err_q;
  logic               corr_q;
  logic   [  K_W-1:0] om_q;
  field_t             field_a_q;
  field_t             field_b_q;
  logic   [CFG.n-1:0] starved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q   <= 1'b0;
      err_q     <= 1'b0;
      corr_q    <= 1'b0;
      om_q      <= '0;
      field_a_q <= '0;
      field_b_q <= '0;
      starved_q <= '0;
    end else begin
      apply_q   <= word_vld_q && !init_i && word_ok;
      err_q     <= word_vld_q && !init_i && !word_ok;
      corr_q    <= word_vld_q && !init_i && code_corr;
      om_q      <= word_om_q;
      field_a_q <= field_a;
      field_b_q <= field_b;
      starved_q <= body.starved[CFG.n-1:0];
    end
  end

  // Received copies: the row of a meeting is read as its word 0 arrives,
  // and written back after its word 1 is applied
  logic                 copy_re;
  logic       [K_W-1:0] copy_raddr;
  copy_row_t            copy_rdata;
  logic                 copy_we;
  logic       [K_W-1:0] copy_waddr;
  copy_row_t            copy_wdata;
  copy_row_t            copy_q;
  grant_row_t           room_q;
  logic       [  K_W:0] init_cnt_q;
  logic                 meet_q;
  logic       [  P-1:0] park_q;
  logic                 range_err_q;

  msf_ram_1r1w #(
      .WIDTH     (COPY_W),
      .DEPTH     (K),
      .WDATA_FALL(1'b0),
      .WADDR_FALL(1'b1),
      .WEN_FALL  (1'b0)
  ) u_copy_ram (
      .clk_i  (clk_i),
      .re_i   (copy_re),
      .raddr_i(copy_raddr),
      .rdata_o(copy_rdata),
      .we_i   (copy_we),
      .waddr_i(copy_waddr),
      .wdata_i(copy_wdata)
  );

  assign copy_re    = !ph;
  assign copy_raddr = row_om_q;
  assign req_om_o   = copy_raddr;

  // Apply field A, then field B on its result. Field B is an increment in
  // every word, so both range checks of a counter are made side by side
  // rather than one after the other, which keeps the granted changes early
  // enough in the cycle for the meter.
  grant_row_t          grant_row;
  park_row_t           park_row;
  grant_row_t          room;
  change_row_t         add_row;
  logic        [N-1:0] held_row;
  logic        [N-1:0] park_row_set;
  logic                range_bad;

  always_comb begin
    ctr_t             change_a;
    logic   [CTR_W:0] change_ab;
    ctr_t             total;
    logic             hit_a;
    logic             hit_b;
    logic             take_a;
    logic             take_b;
    logic   [    1:0] taken;
    ctr_t             change;
    field_t           fld;
    grant_row    = copy_q.grant;
    park_row     = copy_q.park;
    room         = room_q;
    held_row     = idle_held_i[32'(om_q)*N+:N] | park_q[32'(om_q)*N+:N];
    add_row      = '0;
    park_row_set = '0;
    range_bad    = 1'b0;

    // Check and apply the granted changes
    for (int unsigned d = 0; d < N; d++) begin
      for (int unsigned c = 0; c < NUM_CLS; c++) begin
        hit_a = field_a_q.en[d] && field_a_q.grp == CGRP_GRANT + CGRP_W'(c);
        hit_b = field_b_q.en[d] && field_b_q.grp == CGRP_GRANT + CGRP_W'(c);
        change_a = field_a_q.abs ? field_a_q.val[d] - copy_q.grant[d][c] : field_a_q.val[d];
        change_ab = {1'b0, field_a_q.val[d]} + {1'b0, field_b_q.val[d]};
        take_a = hit_a && change_a <= room_q[d][c];
        take_b = hit_b && (take_a ? change_ab <= {1'b0, room_q[d][c]}
                                  : field_b_q.val[d] <= room_q[d][c]);
        taken = {take_a, take_b};
        case (taken)
          2'b11:   total = ctr_t'(change_ab);
          2'b10:   total = change_a;
          2'b01:   total = field_b_q.val[d];
          default: total = '0;
        endcase
        grant_row[d][c] = copy_q.grant[d][c] + total;
        room[d][c]      = room_q[d][c] - total;
        add_row[d][c]   = cred_t'(total);
        if ((hit_a && !take_a) || (hit_b && !take_b)) range_bad = 1'b1;
      end
    end

    // Check and apply the parks
    change = '0;
    for (int unsigned f = 0; f < 2; f++) begin
      fld = (f == 0) ? field_a_q : field_b_q;
      for (int unsigned d = 0; d < N; d++) begin
        if (fld.en[d] && fld.grp == CGRP_PARK) begin
          change = fld.abs ? fld.val[d] - park_row[d] : fld.val[d];
          if (change == ctr_t'(1) && !held_row[d]) begin
            park_row[d]     = park_row[d] + 1'b1;
            held_row[d]     = 1'b1;
            park_row_set[d] = 1'b1;
          end else if (change != '0) begin
            range_bad = 1'b1;
          end
        end
      end
    end
  end

  // Hand the granted changes to the meter
  assign change_o     = apply_q;
  assign change_om_o  = om_q;
  assign change_row_o = add_row;

  // Load the row and its room, requested less granted, in the phase 1 after
  // the read, and keep word 0's result for word 1. The phase selects only
  // at the flop inputs, so the apply path starts at these flops. Requests
  // of the row do not change in the slot of the apply.
  for (genvar d = 0; d < N; d++) begin : g_row
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_q.grant[d] <= '0;
        copy_q.park[d]  <= '0;
        room_q[d]       <= '0;
      end else if (ph_row[d]) begin
        copy_q.grant[d] <= copy_rdata.grant[d];
        copy_q.park[d]  <= copy_rdata.park[d];
        for (int unsigned c = 0; c < NUM_CLS; c++) begin
          room_q[d][c] <= req_i[d][c] - copy_rdata.grant[d][c] + ctr_t'(req_inc_i[d][c]);
        end
      end else if (apply_q) begin
        copy_q.grant[d] <= grant_row[d];
        copy_q.park[d]  <= park_row[d];
        room_q[d]       <= room[d];
      end
    end
  end

  // Write word 1's result back, or zeros while the tables clear
  always_comb begin
    copy_we          = ph && meet_q;
    copy_waddr       = om_q;
    copy_wdata.grant = apply_q ? grant_row : copy_q.grant;
    copy_wdata.park  = apply_q ? park_row : copy_q.park;
    if (init_i) begin
      copy_we    = 32'(init_cnt_q) < K;
      copy_waddr = K_W'(init_cnt_q);
      copy_wdata = '0;
    end
  end

  // Clear the rows after reset, and note a meeting in the apply stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_cnt_q <= '0;
      meet_q     <= 1'b0;
    end else begin
      if (init_i && 32'(init_cnt_q) < K) init_cnt_q <= init_cnt_q + 1'b1;
      meet_q <= word_vld_q && !init_i;
    end
  end

  // Report the idle credits, open requests, starved bits and events

  // Register the open clears of the applied row, decoded to their VOQs; the
  // counter block lets a set of the same cycle win over them
  logic [NV-1:0] open_clr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_clr_q <= '0;
    end else begin
      open_clr_q <= '0;
      if (apply_q) begin
        for (int unsigned d = 0; d < N; d++) begin
          for (int unsigned c = 0; c < NUM_CLS; c++) begin
            open_clr_q[(32'(om_q)*N+d)*NUM_CLS+c] <= room[d][c] == '0;
          end
        end
      end
    end
  end

  assign open_clr_o = open_clr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q      <= '0;
      range_err_q <= 1'b0;
    end else begin
      park_q <= '0;
      if (apply_q) begin
        park_q[32'(om_q)*N+:N] <= park_row_set;
      end
      range_err_q <= err_q || (apply_q && range_bad);
    end
  end

  assign park_o       = park_q;
  assign starved_we_o = apply_q;
  assign starved_om_o = om_q;
  assign starved_o    = starved_q;
  assign corr_o       = corr_q;
  assign err_o        = range_err_q;

`ifndef SYNTHESIS
  // Check every copy of the row written
  logic grant_over;

  always_comb begin
    grant_over = 1'b0;
    for (int unsigned d = 0; d < N; d++) begin
      for (int unsigned c = 0; c < NUM_CLS; c++) begin
        if (room[d][c] > ctr_t'(2047)) grant_over = 1'b1;
      end
    end
  end

  a_grant_within_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_q |-> !grant_over)
  else $error("msf_isched_credit_rx: granted copy passed the requested count");

  a_field_b_increment :
  assert property (@(posedge clk_i) disable iff (!rst_ni) field_a_q.abs |-> field_b_q.en == '0)
  else $error("msf_isched_credit_rx: field B of an absolute word enabled");

  a_park_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (park_o & idle_held_i) == '0)
  else $error("msf_isched_credit_rx: idle credit parked on an output that holds one");
`endif

endmodule
