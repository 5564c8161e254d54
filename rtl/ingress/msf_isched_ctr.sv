// Scheduler plane counters and sweeps

module msf_isched_ctr
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_64,
    localparam int unsigned P      = CFG.n * CFG.k,
    localparam int unsigned NV     = P * NUM_CLS,
    localparam int unsigned VI_W   = $clog2(NV),
    localparam int unsigned OI_W   = $clog2(P),
    localparam int unsigned CRED_W = $clog2(CFG.ibuf_cells + 1),
    localparam int unsigned K_W    = CFG.k > 1 ? $clog2(CFG.k) : 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      ph_i,
    input  logic                                      init_i,
    input  logic [  VI_W-1:0]                         init_idx_i,
    input  logic [      15:0]                         hold_time_i,
    input  logic [      15:0]                         idle_time_i,
    // Enqueue of the previous slot
    input  logic                                      enq_vld_i,
    input  logic [  VI_W-1:0]                         enq_voq_i,
    // Credit of a cell that came back with a bad status, valid in phase 1
    input  logic                                      ret_vld_i,
    input  logic [  VI_W-1:0]                         ret_voq_i,
    // Received copies and idle credit changes
    input  logic [    NV-1:0]                         open_clr_i,
    input  logic [     P-1:0]                         park_i,
    input  logic                                      starved_we_i,
    input  logic [   K_W-1:0]                         starved_om_i,
    input  logic [ CFG.n-1:0]                         starved_i,
    output logic [     P-1:0]                         idle_held_o,
    // Requested counters of the credit word's OM, read in phase 0 and valid
    // in the phase 1 after
    input  logic [   K_W-1:0]                         rx_om_i,
    output logic [ CFG.n-1:0][NUM_CLS-1:0][CTR_W-1:0] rx_req_o,
    output logic [ CFG.n-1:0][NUM_CLS-1:0]            rx_req_inc_o,
    // Counters of the snapshot's OM as folded in phase 0, registered for
    // phase 1
    input  logic [   K_W-1:0]                         snap_om_i,
    output logic [ CFG.n-1:0][NUM_CLS-1:0][CTR_W-1:0] snap_req_o,
    output logic [ CFG.n-1:0][NUM_CLS-1:0][CTR_W-1:0] snap_ret_o,
    output logic [ CFG.n-1:0][  CTR_W-1:0]            snap_iuse_o,
    output logic [ CFG.n-1:0][  CTR_W-1:0]            snap_iret_o,
    // Credited counts
    output logic                                      clr_o,
    output logic [  VI_W-1:0]                         clr_voq_o,
    output logic                                      inc_o,
    output logic [  VI_W-1:0]                         inc_voq_o,
    output logic                                      block_o,
    output logic [  VI_W-1:0]                         block_voq_o,
    output logic [  VI_W-1:0]                         rd_voq_o,
    input  logic [CRED_W-1:0]                         rd_cred_i,
    input  logic                                      stale_i,
    output logic                                      visit_o
);

  localparam int unsigned N = CFG.n;
  localparam int unsigned K = CFG.k;
  localparam int unsigned D_W = N > 1 ? $clog2(N) : 1;
  localparam int unsigned OM_VOQ_W = VI_W - K_W;  // VOQs of one OM
  // Requests and idle uses count in phase 1 and can reach k between folds,
  // returns count in phase 0 and stay below k
  localparam int unsigned INC_W = $clog2(CFG.k + 1);
  localparam int unsigned RINC_W = CFG.k > 2 ? $clog2(CFG.k) : 1;
  localparam int unsigned VSW = $clog2(NV);
  localparam int unsigned OSW = $clog2(P);
  localparam int unsigned TIME_W = 17;
  localparam int unsigned AGE_W = TIME_W - VSW;
  localparam int unsigned IAGE_W = TIME_W - OSW;

  typedef logic [CTR_W-1:0] ctr_t;
  typedef logic [INC_W-1:0] inc_t;
  typedef logic [RINC_W-1:0] rinc_t;

  // Counters of one OM, one RAM row
  typedef struct packed {
    ctr_t [N-1:0]              iret;
    ctr_t [N-1:0]              iuse;
    ctr_t [N-1:0][NUM_CLS-1:0] ret;
    ctr_t [N-1:0][NUM_CLS-1:0] req;
  } ctr_row_t;

  typedef ctr_t [N-1:0][NUM_CLS-1:0] req_row_t;

  // Take the phase from a flop, because it gates the fold that feeds the
  // snapshot. The phase alternates in every cycle.
  logic ph;
  logic ph_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ph_next_q <= 1'b0;
    end else begin
      ph_next_q <= !ph_i;
    end
  end

  assign ph = ph_next_q;

  // Counter increments since the last fold of their row
  inc_t  [     K-1:0][N-1:0][NUM_CLS-1:0] req_inc_q;
  rinc_t [     K-1:0][N-1:0][NUM_CLS-1:0] ret_inc_q;
  inc_t  [     K-1:0][N-1:0]              iuse_inc_q;
  rinc_t [     K-1:0][N-1:0]              iret_inc_q;

  // Age tables
  logic                                   age_re;
  logic  [ AGE_W-1:0]                     age_rdata;
  logic                                   age_we;
  logic  [  VI_W-1:0]                     age_waddr;
  logic  [ AGE_W-1:0]                     age_wdata;
  logic                                   iage_re;
  logic  [IAGE_W-1:0]                     iage_rdata;
  logic                                   iage_we;
  logic  [  OI_W-1:0]                     iage_waddr;
  logic  [IAGE_W-1:0]                     iage_wdata;

  // Per-output idle credit state
  logic  [     P-1:0]                     idle_held_q;
  logic  [     P-1:0]                     idle_new_q;
  logic  [     P-1:0]                     starved_q;

  // VOQs with requested above granted
  logic  [    NV-1:0]                     open_q;
  logic  [    NV-1:0]                     open_now;
  logic  [    NV-1:0]                     open_set;
  logic                                   open_set_vld;
  logic  [  VI_W-1:0]                     open_set_voq;
  logic                                   open_set_vld_q;
  logic  [  VI_W-1:0]                     open_set_voq_q;
  logic  [    NV-1:0]                     open_keep;

  // Enqueue stage
  logic                                   enq_q;
  logic  [  VI_W-1:0]                     enq_voq_q;
  logic  [  OI_W-1:0]                     enq_out;
  logic                                   enq_idle;

  // OM of the fold, one more in every slot, registered from the snapshot's
  // OM in the phase 1 before
  logic  [   K_W-1:0]                     fold_om_q;
  logic  [   K_W-1:0]                     hold_om_q;

  // Keep the OM after the fold in a flop of its own, so that rd_voq_o
  // leaves a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_om_q <= '0;
      hold_om_q <= K_W'(1);
    end else if (ph) begin
      fold_om_q <= snap_om_i + 1'b1;
      hold_om_q <= snap_om_i + K_W'(2);
    end
  end

  // Hold sweep stages
  logic [OM_VOQ_W-1:0] hold_sub_q;
  logic [     K_W-1:0] hold_om;
  logic [    VI_W-1:0] hold_ptr;
  logic                hold_rd_q;
  logic                hold_fire_q;
  logic                hold_q;
  logic [    VI_W-1:0] hold_voq_q;
  logic [   AGE_W-1:0] hold_age_q;
  logic [   AGE_W-1:0] hold_lim_q;
  logic [   AGE_W-1:0] hold_age_inc;
  logic                hold_fire;
  logic                bad_q;
  logic [    VI_W-1:0] bad_voq_q;

  // Idle return sweep stages
  logic [    OI_W-1:0] idle_ptr_q;
  logic                idle_q;
  logic                idle_fire_q;
  logic [    OI_W-1:0] idle_out_q;
  logic [  IAGE_W-1:0] idle_age_q;
  logic [  IAGE_W-1:0] idle_lim_q;
  logic [  IAGE_W-1:0] idle_age_inc;
  logic                idle_fire;
  logic                idle_ret_now;

  msf_isched_table #(
      .WIDTH(AGE_W),
      .DEPTH(NV),
      .READS(1)
  ) u_age_tbl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (age_re),
      .raddr_i(hold_ptr),
      .rdata_o(age_rdata),
      .we_i   (age_we),
      .waddr_i(age_waddr),
      .wdata_i(age_wdata)
  );

  msf_isched_table #(
      .WIDTH(IAGE_W),
      .DEPTH(P),
      .READS(1)
  ) u_iage_tbl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (iage_re),
      .raddr_i(idle_ptr_q),
      .rdata_o(iage_rdata),
      .we_i   (iage_we),
      .waddr_i(iage_waddr),
      .wdata_i(iage_wdata)
  );

  assign age_re  = !init_i && !ph;
  assign iage_re = !init_i && !ph;

  // Register the enqueue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_q     <= 1'b0;
      enq_voq_q <= '0;
    end else if (!ph) begin
      enq_q     <= enq_vld_i && !init_i;
      enq_voq_q <= enq_voq_i;
    end
  end

  // Take the idle credit when no cell of the VOQ waits for a grant. A park
  // of the previous cycle is not yet in the held bits, so it is added here.
  assign enq_out  = enq_voq_q[VI_W-1:CLS_W];
  assign enq_idle = !open_now[enq_voq_q] && (idle_held_q[enq_out] || park_i[enq_out]);

  // Track the VOQs with requested above granted. The receiver registers
  // its clears, which come from the previous cycle, so a set of that cycle
  // still wins over them.
  assign open_now = open_q & ~(open_clr_i & ~open_keep);

  always_comb begin
    open_set_vld = 1'b0;
    open_set_voq = enq_voq_q;
    if (ph && enq_q && !enq_idle) begin
      open_set_vld = 1'b1;
    end
    if (!ph && hold_fire_q && rd_cred_i != '0) begin
      open_set_vld = 1'b1;
      open_set_voq = hold_voq_q;
    end
    open_set = '0;
    open_set[open_set_voq] = open_set_vld;
    open_keep = '0;
    open_keep[open_set_voq_q] = open_set_vld_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= '0;
      open_set_vld_q <= 1'b0;
      open_set_voq_q <= '0;
    end else begin
      open_q         <= open_now | open_set;
      open_set_vld_q <= open_set_vld;
      open_set_voq_q <= open_set_voq;
    end
  end

  // Round both limits up to whole sweeps, so no credit returns early
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_lim_q <= '0;
      idle_lim_q <= '0;
    end else begin
      hold_lim_q <= AGE_W'((TIME_W'(hold_time_i) + TIME_W'(NV - 1)) >> VSW);
      idle_lim_q <= IAGE_W'((TIME_W'(idle_time_i) + TIME_W'(P - 1)) >> OSW);
    end
  end

  // Age the head of every VOQ, one per slot. The sweep visits a VOQ of the
  // OM whose row is folded in the next slot, so that a hold return can go
  // into that fold whole instead of into the small increments.
  assign hold_om      = hold_om_q;
  assign hold_ptr     = {hold_om, hold_sub_q};
  assign hold_age_inc = (&age_rdata) ? age_rdata : age_rdata + 1'b1;
  assign hold_fire    = ph && hold_rd_q && stale_i && hold_age_inc >= hold_lim_q;
  assign rd_voq_o     = hold_ptr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_sub_q  <= '0;
      hold_rd_q   <= 1'b0;
      hold_q      <= 1'b0;
      hold_fire_q <= 1'b0;
      hold_voq_q  <= '0;
      hold_age_q  <= '0;
      bad_q       <= 1'b0;
      bad_voq_q   <= '0;
    end else if (!ph) begin
      hold_rd_q   <= !init_i;
      hold_q      <= 1'b0;
      hold_fire_q <= 1'b0;
      bad_q       <= 1'b0;
    end else begin
      hold_rd_q   <= 1'b0;
      hold_q      <= hold_rd_q;
      hold_fire_q <= hold_fire;
      hold_voq_q  <= hold_ptr;
      hold_age_q  <= (hold_fire || !stale_i) ? '0 : hold_age_inc;
      bad_q       <= ret_vld_i && !init_i;
      bad_voq_q   <= ret_voq_i;
      if (hold_rd_q && 32'(hold_om) == K - 1) begin
        hold_sub_q <= hold_sub_q + 1'b1;
      end
    end
  end

  // Register the sweep outputs from the state of the next cycle
  // The phase of the next cycle is the inverse of ph_i, which ph_next_q
  // takes, so visit_o, clr_o and block_o keep their cycle and leave a flop.
  logic visit_q;
  logic hold_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_q    <= 1'b0;
      hold_out_q <= 1'b0;
    end else begin
      visit_q    <= !ph_i && !ph && !init_i;
      hold_out_q <= ph_i && hold_fire;
    end
  end

  assign visit_o = visit_q;

  // Age every idle credit, one output per slot
  assign idle_age_inc = (&iage_rdata) ? iage_rdata : iage_rdata + 1'b1;
  assign idle_fire    = ph && hold_rd_q && idle_held_q[idle_ptr_q] && !idle_new_q[idle_ptr_q]
                        && starved_q[idle_ptr_q] && idle_age_inc >= idle_lim_q;
  assign idle_ret_now = !ph && idle_fire_q && idle_held_q[idle_out_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_ptr_q  <= '0;
      idle_q      <= 1'b0;
      idle_fire_q <= 1'b0;
      idle_out_q  <= '0;
      idle_age_q  <= '0;
    end else if (!ph) begin
      idle_q      <= 1'b0;
      idle_fire_q <= 1'b0;
    end else begin
      idle_q <= hold_rd_q;
      idle_fire_q <= idle_fire;
      idle_out_q <= idle_ptr_q;
      idle_age_q  <= (idle_fire || !idle_held_q[idle_ptr_q] || idle_new_q[idle_ptr_q])
                     ? '0 : idle_age_inc;
      if (hold_rd_q) begin
        idle_ptr_q <= (32'(idle_ptr_q) == P - 1) ? '0 : idle_ptr_q + 1'b1;
      end
    end
  end

  // Write the age tables
  always_comb begin
    age_we     = 1'b0;
    age_waddr  = hold_voq_q;
    age_wdata  = hold_age_q;
    iage_we    = 1'b0;
    iage_waddr = idle_out_q;
    iage_wdata = idle_age_q;
    if (init_i) begin
      age_we     = 1'b1;
      age_waddr  = init_idx_i;
      age_wdata  = '0;
      iage_we    = 1'b1;
      iage_waddr = init_idx_i[OI_W-1:0];
      iage_wdata = '0;
    end else if (!ph) begin
      age_we  = hold_q;
      iage_we = idle_q;
    end
  end

  // Count the events of the cycle
  logic req_ev;
  logic ret_ev;
  logic iuse_ev;
  logic iret_ev;
  logic hold_now;
  logic fold;

  assign req_ev   = ph && enq_q && !enq_idle;
  assign iuse_ev  = ph && enq_q && enq_idle;
  assign ret_ev   = !ph && bad_q;
  assign iret_ev  = idle_ret_now;
  assign hold_now = !ph && hold_fire_q;
  assign fold     = !ph && !init_i;

  // Counter rows, read for the snapshot in phase 1 and for the credit
  // word's OM in phase 0, and written with the fold in phase 0
  logic               row_re;
  logic     [K_W-1:0] row_raddr;
  ctr_row_t           row_rdata;
  logic               row_we;
  logic     [K_W-1:0] row_waddr;
  ctr_row_t           row_wdata;

  // Launch the folded row on the rising edge
  // It is the row read with the increments added, which does not fit the
  // half cycle of a falling-edge launch.
  msf_ram_1r1w #(
      .WIDTH     ($bits(ctr_row_t)),
      .DEPTH     (K),
      .WDATA_FALL(1'b0),
      .WADDR_FALL(1'b1),
      .WEN_FALL  (1'b0)
  ) u_row_ram (
      .clk_i  (clk_i),
      .re_i   (row_re),
      .raddr_i(row_raddr),
      .rdata_o(row_rdata),
      .we_i   (row_we),
      .waddr_i(row_waddr),
      .wdata_i(row_wdata)
  );

  // The snapshot's OM advances by one per slot, so phase 1 reads the row
  // of the next slot's fold
  assign row_re    = 1'b1;
  assign row_raddr = ph ? fold_om_q + 1'b1 : rx_om_i;

  // Fold the increments and the events of this cycle into the row
  ctr_row_t fold_row;

  always_comb begin
    for (int unsigned d = 0; d < N; d++) begin
      for (int unsigned c = 0; c < NUM_CLS; c++) begin
        logic [VI_W-1:0] voq;
        logic            held;
        voq = {fold_om_q, D_W'(d), CLS_W'(c)};
        held = hold_now && hold_voq_q == voq;
        fold_row.req[d][c] = row_rdata.req[d][c] + ctr_t'(req_inc_q[fold_om_q][d][c])
                             + (held ? ctr_t'(rd_cred_i) : '0);
        fold_row.ret[d][c] = row_rdata.ret[d][c] + ctr_t'(ret_inc_q[fold_om_q][d][c])
                             + ctr_t'(ret_ev && bad_voq_q == voq)
                             + (held ? ctr_t'(rd_cred_i) : '0);
      end
      fold_row.iuse[d] = row_rdata.iuse[d] + ctr_t'(iuse_inc_q[fold_om_q][d]);
      fold_row.iret[d] = row_rdata.iret[d] + ctr_t'(iret_inc_q[fold_om_q][d])
                         + ctr_t'(iret_ev && idle_out_q == {fold_om_q, D_W'(d)});
    end
  end

  always_comb begin
    row_we    = fold;
    row_waddr = fold_om_q;
    row_wdata = fold_row;
    if (init_i) begin
      row_we    = 32'(init_idx_i) < K;
      row_waddr = K_W'(init_idx_i);
      row_wdata = '0;
    end
  end

  // Register the snapshot at the fold
  ctr_row_t snap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else if (fold) begin
      snap_q <= fold_row;
    end
  end

  assign snap_req_o  = snap_q.req;
  assign snap_ret_o  = snap_q.ret;
  assign snap_iuse_o = snap_q.iuse;
  assign snap_iret_o = snap_q.iret;

  // Add each event to its increment unless its row is folded in this cycle
  for (genvar o = 0; o < K; o++) begin : g_inc_om
    logic folded;
    assign folded = fold && 32'(fold_om_q) == o;
    for (genvar d = 0; d < N; d++) begin : g_inc_out
      localparam logic [K_W+D_W-1:0] Out = {K_W'(o), D_W'(d)};
      for (genvar c = 0; c < NUM_CLS; c++) begin : g_inc_cls
        localparam logic [VI_W-1:0] Voq = {Out, CLS_W'(c)};
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            req_inc_q[o][d][c] <= '0;
            ret_inc_q[o][d][c] <= '0;
          end else if (folded) begin
            req_inc_q[o][d][c] <= '0;
            ret_inc_q[o][d][c] <= '0;
          end else begin
            if (req_ev && enq_voq_q == Voq) req_inc_q[o][d][c] <= req_inc_q[o][d][c] + 1'b1;
            if (ret_ev && bad_voq_q == Voq) ret_inc_q[o][d][c] <= ret_inc_q[o][d][c] + 1'b1;
          end
        end
      end
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          iuse_inc_q[o][d] <= '0;
          iret_inc_q[o][d] <= '0;
        end else if (folded) begin
          iuse_inc_q[o][d] <= '0;
          iret_inc_q[o][d] <= '0;
        end else begin
          if (iuse_ev && enq_out == Out) iuse_inc_q[o][d] <= iuse_inc_q[o][d] + 1'b1;
          if (iret_ev && idle_out_q == Out) iret_inc_q[o][d] <= iret_inc_q[o][d] + 1'b1;
        end
      end
    end
  end

  // Give the requested counters of the credit word's OM in the phase 1
  // after the read, with their increments, and the enqueue of that cycle
  // apart, so that they hold for the slot that follows. No fold touches that row
  // in the slot, and requests only grow in phase 1. At k of 4 or less the
  // row can be folded in the cycle of the read, which the RAM returns as
  // old data, so the fold is forwarded.
  logic     [K_W-1:0] rx_rd_om_q;
  logic     [K_W-1:0] rx_om_q;
  req_row_t           rx_rdata;

  if (K <= 4) begin : g_rx_fwd
    logic     fwd_q;
    req_row_t fwd_row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fwd_q     <= 1'b0;
        fwd_row_q <= '0;
      end else if (!ph) begin
        fwd_q     <= fold && fold_om_q == rx_om_i;
        fwd_row_q <= fold_row.req;
      end
    end

    assign rx_rdata = fwd_q ? fwd_row_q : row_rdata.req;
  end else begin : g_rx_ram
    assign rx_rdata = row_rdata.req;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_rd_om_q <= '0;
      rx_om_q    <= '0;
    end else if (!ph) begin
      rx_rd_om_q <= rx_om_i;
    end else begin
      rx_om_q <= rx_rd_om_q;
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < N; d++) begin
      for (int unsigned c = 0; c < NUM_CLS; c++) begin
        rx_req_o[d][c]     = rx_rdata[d][c] + ctr_t'(req_inc_q[rx_rd_om_q][d][c]);
        rx_req_inc_o[d][c] = req_ev && enq_voq_q == {rx_rd_om_q, D_W'(d), CLS_W'(c)};
      end
    end
  end

  // Drive credited-count changes
  assign clr_o       = hold_out_q;
  assign clr_voq_o   = hold_voq_q;
  assign block_o     = hold_out_q;
  assign block_voq_o = hold_voq_q;
  assign inc_o       = ph && enq_q && enq_idle;
  assign inc_voq_o   = enq_voq_q;

  // Update the idle credit state
  logic [P-1:0] idle_held_d;
  logic [P-1:0] idle_new_d;

  // A park of this cycle can be taken by the enqueue of this cycle, so the
  // clears come after it
  always_comb begin
    idle_held_d = idle_held_q | park_i;
    idle_new_d  = idle_new_q;
    if (ph && enq_q && enq_idle) begin
      idle_held_d[enq_out] = 1'b0;
    end
    if (ph && hold_rd_q) begin
      idle_new_d[idle_ptr_q] = 1'b0;
    end
    if (idle_ret_now) begin
      idle_held_d[idle_out_q] = 1'b0;
    end
    idle_new_d = idle_new_d | park_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_held_q <= '0;
      idle_new_q  <= '0;
      starved_q   <= '0;
    end else begin
      idle_held_q <= idle_held_d;
      idle_new_q  <= idle_new_d;
      if (starved_we_i && !init_i) begin
        for (int unsigned d = 0; d < N; d++) begin
          starved_q[32'(starved_om_i)*N+d] <= starved_i[d];
        end
      end
    end
  end

  assign idle_held_o = idle_held_q;

`ifndef SYNTHESIS
  a_hold_n_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clr_o |-> rd_cred_i != '0)
  else $error("msf_isched_ctr: hold return of a VOQ without credited cells");

  a_enq_no_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_i |-> !enq_vld_i)
  else $error("msf_isched_ctr: enqueue during table initialization");

  a_hold_in_fold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hold_now |-> hold_voq_q[VI_W-1-:K_W] == fold_om_q)
  else $error("msf_isched_ctr: hold return outside the row being folded");

  a_rx_not_folded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fold |-> fold_om_q != rx_om_q)
  else $error("msf_isched_ctr: credit word's row folded while it is applied");

  logic inc_over;

  always_comb begin
    inc_over = 1'b0;
    for (int unsigned o = 0; o < K; o++) begin
      if (!(fold && 32'(fold_om_q) == o)) begin
        for (int unsigned d = 0; d < N; d++) begin
          if (iuse_ev && 32'(enq_out) == o * N + d && &iuse_inc_q[o][d]) inc_over = 1'b1;
          if (iret_ev && 32'(idle_out_q) == o * N + d && &iret_inc_q[o][d]) inc_over = 1'b1;
          for (int unsigned c = 0; c < NUM_CLS; c++) begin
            if (req_ev && 32'(enq_voq_q) == (o * N + d) * NUM_CLS + c && &req_inc_q[o][d][c]) begin
              inc_over = 1'b1;
            end
            if (ret_ev && 32'(bad_voq_q) == (o * N + d) * NUM_CLS + c && &ret_inc_q[o][d][c]) begin
              inc_over = 1'b1;
            end
          end
        end
      end
    end
  end

  a_inc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inc_over)
  else $error("msf_isched_ctr: counter increment overflowed between folds");

  a_phase_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_i |-> ph == ph_i)
  else $error("msf_isched_ctr: registered phase differs from the time base");

  a_fold_om :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fold |-> fold_om_q == snap_om_i)
  else $error("msf_isched_ctr: fold row differs from the snapshot's OM");

  a_idle_sweep_mod :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(idle_ptr_q) < P)
  else $error("msf_isched_ctr: idle sweep pointer out of range");

  a_park_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (park_i & idle_held_q) == '0)
  else $error("msf_isched_ctr: idle credit parked on an output that holds one");

  a_sweep_outputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      visit_o == (ph && hold_rd_q) && clr_o == (!ph && hold_fire_q)
      && hold_om_q == fold_om_q + 1'b1)
  else $error("msf_isched_ctr: registered sweep output differs from the sweep state");
`endif

endmodule
