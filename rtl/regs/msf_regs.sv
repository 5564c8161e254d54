// APB4 register block

module msf_regs
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_64,
    localparam int unsigned P   = CFG.n * CFG.k,
    localparam int unsigned CP  = CFG.m * CFG.k
) (
    input  logic                  clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic      [     15:0] paddr_i,
    input  logic      [     31:0] pwdata_i,
    input  logic      [      3:0] pstrb_i,
    // Every access is served whatever its protection type
    // verilator lint_off UNUSEDSIGNAL
    input  logic      [      2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic      [     31:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,
    output cfg_regs_t             cfg_o,
    output logic      [SHARE_W-1:0] share_o,
    output logic                  stat_rd_o,
    output logic      [     10:0] stat_addr_o,
    input  logic                  stat_vld_i,
    input  logic      [     31:0] stat_data_i,
    input  in_ev_t    [    P-1:0] in_ev_i,
    input  eg_ev_t    [    P-1:0] eg_ev_i,
    input  cp_ev_t    [   CP-1:0] cp_ev_i,
    input  om_ev_t    [CFG.k-1:0] om_ev_i
);

  localparam int unsigned K = CFG.k;

  // Register addresses
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_VERSION = 16'h0004;
  localparam logic [15:0] ADDR_BUILD = 16'h0008;
  localparam logic [15:0] ADDR_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_CTRL = 16'h0010;
  localparam logic [15:0] ADDR_CREDIT_CAP = 16'h0014;
  localparam logic [15:0] ADDR_IDLE_LIMIT = 16'h0018;
  localparam logic [15:0] ADDR_IDLE_RET_TIME = 16'h001C;
  localparam logic [15:0] ADDR_CREDIT_HOLD_TIME = 16'h0020;
  localparam logic [15:0] ADDR_THRESH_SHIFT = 16'h0024;
  localparam logic [15:0] ADDR_RESYNC_INTERVAL = 16'h0028;
  localparam logic [15:0] ADDR_ALLOC_WEIGHT = 16'h002C;
  localparam logic [15:0] ADDR_CREDIT_WEIGHT = 16'h0030;
  localparam logic [15:0] ADDR_CREDIT_SHARE = 16'h0038;
  localparam logic [15:0] ADDR_PORT_EN_IN_LO = 16'h0040;
  localparam logic [15:0] ADDR_PORT_EN_IN_HI = 16'h0044;
  localparam logic [15:0] ADDR_PORT_EN_OUT_LO = 16'h0048;
  localparam logic [15:0] ADDR_PORT_EN_OUT_HI = 16'h004C;
  localparam logic [15:0] ADDR_INT_STATUS = 16'h0080;
  localparam logic [15:0] ADDR_INT_ENABLE = 16'h0084;
  localparam logic [15:0] ADDR_INT_TEST = 16'h0088;
  localparam logic [15:0] ADDR_ERR_FIRST = 16'h0090;
  localparam logic [15:0] ADDR_ERR_COUNT = 16'h0094;
  localparam logic [15:0] ADDR_ERR_CLEAR = 16'h0098;
  localparam logic [15:0] ADDR_STAT_FIRST = 16'h1000;
  localparam logic [15:0] ADDR_STAT_LAST = 16'h2FFC;

  // Fixed values
  localparam logic [31:0] ID_VALUE = 32'h4D53_4643;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUILD_VALUE = {8'd0, 8'(CFG.m), 8'(CFG.k), 8'(CFG.n)};
  localparam logic [MAX_PORTS-1:0] PORT_MASK = MAX_PORTS'((65'd1 << P) - 1);
  localparam int unsigned NUM_INT = 9;
  localparam int unsigned NUM_ERR_EV = 15;
  localparam logic [7:0] CREDIT_CAP_MAX = 8'd128;
  localparam logic [SHARE_W-1:0] CREDIT_SHARE_RESET = SHARE_W'(8);

  // Interrupt bits
  localparam int unsigned INT_ECC_UNCORR = 0;
  localparam int unsigned INT_HDR_DROP = 1;
  localparam int unsigned INT_Q_MISMATCH = 2;
  localparam int unsigned INT_PLANE_ERR = 3;
  localparam int unsigned INT_SEQ_GAP = 4;
  localparam int unsigned INT_SEQ_REPEAT = 5;
  localparam int unsigned INT_FATAL = 6;
  localparam int unsigned INT_RX_DROP = 7;
  localparam int unsigned INT_CONG_DROP = 8;

  // Error events in ascending event number
  localparam logic [NUM_ERR_EV-1:0][4:0] ERR_EV_NUM = {
    5'd31,
    5'd29,
    5'd28,
    5'd26,
    5'd25,
    5'd22,
    5'd21,
    5'd20,
    5'd18,
    5'd17,
    5'd12,
    5'd11,
    5'd9,
    5'd7,
    5'd6
  };

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_STAT,
    APB_DONE
  } apb_state_e;

  // Error events whose index is an OM and whose field is a count
  localparam logic [NUM_ERR_EV-1:0] ERR_OM_EV = 15'b111_0011_0000_0000;

  typedef logic [MAX_PORTS-1:0][NUM_ERR_EV-1:0] err_vec_t;

  apb_state_e state_q;
  logic [31:0] prdata_q;
  logic pready_q;
  logic pslverr_q;
  logic stat_rd_q;
  logic [10:0] stat_addr_q;

  logic ctrl_en_q;
  logic init_done_q;
  logic [$clog2(INIT_CYCLES)-1:0] init_count_q;
  logic [7:0] credit_cap_q;
  logic [6:0] idle_limit_q;
  logic [15:0] idle_ret_time_q;
  logic [15:0] credit_hold_time_q;
  logic [3:0] thresh_shift_q;
  logic [7:0] resync_interval_q;
  logic [23:0] alloc_weight_q;
  logic [23:0] credit_weight_q;
  logic [SHARE_W-1:0] credit_share_q;
  logic [MAX_PORTS-1:0] port_en_in_q;
  logic [MAX_PORTS-1:0] port_en_out_q;
  logic [NUM_INT-1:0] int_status_q;
  logic [NUM_INT-1:0] int_enable_q;
  logic [NUM_INT-1:0] int_pend_q;
  logic err_vld_q;
  logic [4:0] err_ev_q;
  logic [5:0] err_idx_q;
  logic [31:0] err_count_q;

  logic access;
  logic stat_hit;
  logic [31:0] wmask;
  logic [31:0] rd_value;
  logic addr_ok;
  logic wr_ok;
  logic [7:0] cap_merged;
  logic do_write;
  logic [NUM_INT-1:0] int_clear;
  logic [NUM_INT-1:0] int_test;
  logic err_clear;

  logic [NUM_INT-1:0] int_raw_q;
  logic [NUM_INT-1:0] int_set;
  err_vec_t err_raw_q;
  logic [MAX_PORTS-1:0][3:0] err_row_cnt;
  logic [7:0][6:0] err_grp_cnt_q;
  logic [K-1:0][5:0] err_om_q;
  logic [8:0] err_om_total_q;
  logic [7:0][6:0] err_grp_sum;
  logic [8:0] err_om_sum;
  logic [NUM_ERR_EV-1:0] err_any;
  logic [NUM_ERR_EV-1:0][5:0] err_first_idx;
  logic [10:0] err_total;
  logic [4:0] err_pick_ev;
  logic [5:0] err_pick_idx;
  logic [32:0] err_count_sum;
  logic [NUM_ERR_EV-1:0] err_any_q;
  logic [NUM_ERR_EV-1:0][5:0] err_first_idx_q;
  logic [10:0] err_delta_q;
  logic err_new_vld_q;
  logic [4:0] err_new_ev_q;
  logic [5:0] err_new_idx_q;
  logic [10:0] err_pend_delta_q;
  logic err_pend_vld_q;
  logic [4:0] err_pend_ev_q;
  logic [5:0] err_pend_idx_q;

  // Decode the access phase
  assign access = psel_i && penable_i && state_q == APB_IDLE;
  assign stat_hit = paddr_i >= ADDR_STAT_FIRST && paddr_i <= ADDR_STAT_LAST && paddr_i[1:0] == 2'b00;

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) wmask[b*8+:8] = {8{pstrb_i[b]}};
  end

  // Read values and address check
  always_comb begin
    rd_value = '0;
    addr_ok  = 1'b1;
    wr_ok    = 1'b1;
    case (paddr_i)
      ADDR_ID: begin
        rd_value = ID_VALUE;
        wr_ok    = 1'b0;
      end
      ADDR_VERSION: begin
        rd_value = VERSION_VALUE;
        wr_ok    = 1'b0;
      end
      ADDR_BUILD: begin
        rd_value = BUILD_VALUE;
        wr_ok    = 1'b0;
      end
      ADDR_STATUS: begin
        rd_value = 32'(init_done_q);
        wr_ok    = 1'b0;
      end
      ADDR_CTRL:             rd_value = 32'(ctrl_en_q);
      ADDR_CREDIT_CAP:       rd_value = 32'(credit_cap_q);
      ADDR_IDLE_LIMIT:       rd_value = 32'(idle_limit_q);
      ADDR_IDLE_RET_TIME:    rd_value = 32'(idle_ret_time_q);
      ADDR_CREDIT_HOLD_TIME: rd_value = 32'(credit_hold_time_q);
      ADDR_THRESH_SHIFT:     rd_value = 32'(thresh_shift_q);
      ADDR_RESYNC_INTERVAL:  rd_value = 32'(resync_interval_q);
      ADDR_ALLOC_WEIGHT:     rd_value = 32'(alloc_weight_q);
      ADDR_CREDIT_WEIGHT:    rd_value = 32'(credit_weight_q);
      ADDR_CREDIT_SHARE:     rd_value = 32'(credit_share_q);
      ADDR_PORT_EN_IN_LO:    rd_value = port_en_in_q[31:0];
      ADDR_PORT_EN_IN_HI:    rd_value = port_en_in_q[63:32];
      ADDR_PORT_EN_OUT_LO:   rd_value = port_en_out_q[31:0];
      ADDR_PORT_EN_OUT_HI:   rd_value = port_en_out_q[63:32];
      ADDR_INT_STATUS:       rd_value = 32'(int_status_q);
      ADDR_INT_ENABLE:       rd_value = 32'(int_enable_q);
      ADDR_INT_TEST:         rd_value = '0;
      ADDR_ERR_FIRST: begin
        rd_value = {10'd0, err_idx_q, 3'd0, err_ev_q, 7'd0, err_vld_q};
        wr_ok    = 1'b0;
      end
      ADDR_ERR_COUNT: begin
        rd_value = err_count_q;
        wr_ok    = 1'b0;
      end
      ADDR_ERR_CLEAR:        rd_value = '0;
      default: begin
        addr_ok = stat_hit;
        wr_ok   = 1'b0;
      end
    endcase
  end

  // Refuse a credit cap outside 1 to the maximum
  assign cap_merged = (credit_cap_q & ~wmask[7:0]) | (pwdata_i[7:0] & wmask[7:0]);

  always_comb begin
    do_write = access && pwrite_i && addr_ok && wr_ok;
    if (paddr_i == ADDR_CREDIT_CAP && (cap_merged == '0 || cap_merged > CREDIT_CAP_MAX)) begin
      do_write = 1'b0;
    end
  end

  // Run the APB handshake with one wait state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= APB_IDLE;
      prdata_q    <= '0;
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      stat_rd_q   <= 1'b0;
      stat_addr_q <= '0;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      stat_rd_q <= 1'b0;
      case (state_q)
        APB_IDLE: begin
          if (access) begin
            if (stat_hit && !pwrite_i) begin
              state_q     <= APB_STAT;
              stat_rd_q   <= 1'b1;
              stat_addr_q <= 11'((paddr_i - ADDR_STAT_FIRST) >> 2);
            end else begin
              state_q   <= APB_DONE;
              pready_q  <= 1'b1;
              pslverr_q <= !(addr_ok && (!pwrite_i || wr_ok)) || (pwrite_i && !do_write);
              prdata_q  <= pwrite_i ? '0 : rd_value;
            end
          end
        end
        APB_STAT: begin
          if (stat_vld_i) begin
            state_q  <= APB_DONE;
            pready_q <= 1'b1;
            prdata_q <= stat_data_i;
          end
        end
        default: begin
          state_q <= APB_IDLE;
        end
      endcase
    end
  end

  assign prdata_o    = prdata_q;
  assign pready_o    = pready_q;
  assign pslverr_o   = pslverr_q;
  assign stat_rd_o   = stat_rd_q;
  assign stat_addr_o = stat_addr_q;

  // Hold traffic off while the units clear their tables after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      init_count_q <= init_count_q + 1'b1;
      init_done_q  <= &init_count_q;
    end
  end

  // Write the configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_en_q          <= 1'b0;
      credit_cap_q       <= CREDIT_CAP_MAX;
      idle_limit_q       <= 7'd64;
      idle_ret_time_q    <= 16'd1024;
      credit_hold_time_q <= 16'd4096;
      thresh_shift_q     <= 4'd0;
      resync_interval_q  <= 8'd8;
      alloc_weight_q     <= 24'h010101;
      credit_weight_q    <= 24'h010101;
      credit_share_q     <= CREDIT_SHARE_RESET;
      port_en_in_q       <= PORT_MASK;
      port_en_out_q      <= PORT_MASK;
      int_enable_q       <= '0;
    end else if (do_write) begin
      case (paddr_i)
        ADDR_CTRL: if (pstrb_i[0]) ctrl_en_q <= pwdata_i[0];
        ADDR_CREDIT_CAP: credit_cap_q <= cap_merged;
        ADDR_IDLE_LIMIT: if (pstrb_i[0]) idle_limit_q <= pwdata_i[6:0];
        ADDR_IDLE_RET_TIME:
        idle_ret_time_q <= (idle_ret_time_q & ~wmask[15:0]) | (pwdata_i[15:0] & wmask[15:0]);
        ADDR_CREDIT_HOLD_TIME:
        credit_hold_time_q <= (credit_hold_time_q & ~wmask[15:0]) | (pwdata_i[15:0] & wmask[15:0]);
        ADDR_THRESH_SHIFT: if (pstrb_i[0]) thresh_shift_q <= pwdata_i[3:0];
        ADDR_RESYNC_INTERVAL: if (pstrb_i[0]) resync_interval_q <= pwdata_i[7:0];
        ADDR_ALLOC_WEIGHT:
        alloc_weight_q <= (alloc_weight_q & ~wmask[23:0]) | (pwdata_i[23:0] & wmask[23:0]);
        ADDR_CREDIT_WEIGHT:
        credit_weight_q <= (credit_weight_q & ~wmask[23:0]) | (pwdata_i[23:0] & wmask[23:0]);
        ADDR_CREDIT_SHARE: if (pstrb_i[0]) credit_share_q <= pwdata_i[SHARE_W-1:0];
        ADDR_PORT_EN_IN_LO:
        port_en_in_q[31:0] <= ((port_en_in_q[31:0] & ~wmask) | (pwdata_i & wmask)) & PORT_MASK[31:0];
        ADDR_PORT_EN_IN_HI:
        port_en_in_q[63:32] <= ((port_en_in_q[63:32] & ~wmask) | (pwdata_i & wmask))
                               & PORT_MASK[63:32];
        ADDR_PORT_EN_OUT_LO:
        port_en_out_q[31:0] <= ((port_en_out_q[31:0] & ~wmask) | (pwdata_i & wmask))
                               & PORT_MASK[31:0];
        ADDR_PORT_EN_OUT_HI:
        port_en_out_q[63:32] <= ((port_en_out_q[63:32] & ~wmask) | (pwdata_i & wmask))
                                & PORT_MASK[63:32];
        ADDR_INT_ENABLE:
        int_enable_q <= (int_enable_q & ~wmask[NUM_INT-1:0]) | (pwdata_i[NUM_INT-1:0] & wmask[NUM_INT-1:0]);
        default: ;
      endcase
    end
  end

  // Decode the writes that act on status
  assign int_clear = do_write && paddr_i == ADDR_INT_STATUS ? pwdata_i[NUM_INT-1:0] & wmask[NUM_INT-1:0] : '0;
  assign int_test = do_write && paddr_i == ADDR_INT_TEST ? pwdata_i[NUM_INT-1:0] & wmask[NUM_INT-1:0] : '0;
  assign err_clear = do_write && paddr_i == ADDR_ERR_CLEAR && pstrb_i[0] && pwdata_i[0];

  // Collect interrupt sources and error events of the cycle
  function automatic logic [NUM_INT-1:0] int_sources();
    logic [NUM_INT-1:0] src;
    src = '0;
    for (int unsigned idx = 0; idx < P; idx++) begin
      src[INT_ECC_UNCORR] |= in_ev_i[idx].ecc_uncorr;
      src[INT_HDR_DROP] |= in_ev_i[idx].hdr_drop | eg_ev_i[idx].hdr_drop;
      src[INT_Q_MISMATCH] |= in_ev_i[idx].q_mismatch;
      src[INT_PLANE_ERR] |= in_ev_i[idx].plane_err;
      src[INT_SEQ_GAP] |= eg_ev_i[idx].seq_gap;
      src[INT_SEQ_REPEAT] |= eg_ev_i[idx].seq_repeat;
      src[INT_FATAL] |= in_ev_i[idx].fatal;
      src[INT_RX_DROP] |= in_ev_i[idx].bad_dst | in_ev_i[idx].bad_cls | in_ev_i[idx].malformed;
      src[INT_CONG_DROP] |= in_ev_i[idx].thr_drop | in_ev_i[idx].full_drop;
    end
    for (int unsigned idx = 0; idx < CP; idx++) begin
      src[INT_ECC_UNCORR] |= cp_ev_i[idx].ecc_uncorr;
      src[INT_HDR_DROP] |= cp_ev_i[idx].hdr_drop;
    end
    for (int unsigned idx = 0; idx < K; idx++) begin
      src[INT_ECC_UNCORR] |= |om_ev_i[idx].ecc_uncorr;
      src[INT_HDR_DROP] |= |om_ev_i[idx].hdr_drop;
      src[INT_Q_MISMATCH] |= |om_ev_i[idx].q_mismatch;
      src[INT_PLANE_ERR] |= |om_ev_i[idx].plane_err;
      src[INT_FATAL] |= om_ev_i[idx].fatal;
    end
    return src;
  endfunction

  function automatic err_vec_t err_sources();
    err_vec_t src;
    src = '0;
    for (int unsigned idx = 0; idx < P; idx++) begin
      src[idx][0] = in_ev_i[idx].hdr_drop;
      src[idx][1] = in_ev_i[idx].q_mismatch;
      src[idx][2] = in_ev_i[idx].ecc_uncorr;
      src[idx][3] = in_ev_i[idx].plane_err;
      src[idx][4] = in_ev_i[idx].fatal;
      src[idx][5] = eg_ev_i[idx].seq_gap;
      src[idx][6] = eg_ev_i[idx].seq_repeat;
      src[idx][7] = eg_ev_i[idx].hdr_drop;
    end
    for (int unsigned idx = 0; idx < K; idx++) begin
      src[idx][8]  = |om_ev_i[idx].plane_err;
      src[idx][9]  = om_ev_i[idx].fatal;
      src[idx][12] = |om_ev_i[idx].ecc_uncorr;
      src[idx][13] = |om_ev_i[idx].hdr_drop;
      src[idx][14] = |om_ev_i[idx].q_mismatch;
    end
    for (int unsigned idx = 0; idx < CP; idx++) begin
      src[idx][10] = cp_ev_i[idx].ecc_uncorr;
      src[idx][11] = cp_ev_i[idx].hdr_drop;
    end
    return src;
  endfunction

  // Register the events once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_raw_q <= '0;
      err_raw_q <= '0;
      err_om_q  <= '0;
    end else begin
      int_raw_q <= int_sources();
      err_raw_q <= err_sources();
      for (int unsigned idx = 0; idx < K; idx++) begin
        err_om_q[idx] <= 6'(om_ev_i[idx].plane_err) + 6'(om_ev_i[idx].fatal)
                       + 6'(om_ev_i[idx].ecc_uncorr) + 6'(om_ev_i[idx].hdr_drop)
                       + 6'(om_ev_i[idx].q_mismatch);
      end
    end
  end

  // Count errors per row, in groups of eight rows
  // An OM event field carries a count, so those rows add their count rather
  // than one per event number.
  always_comb begin
    for (int unsigned row = 0; row < MAX_PORTS; row++) begin
      err_row_cnt[row] = '0;
      for (int unsigned e = 0; e < NUM_ERR_EV; e++) begin
        if (!ERR_OM_EV[e]) err_row_cnt[row] += 4'(err_raw_q[row][e]);
      end
    end
  end

  always_comb begin
    for (int unsigned grp = 0; grp < 8; grp++) begin
      err_grp_sum[grp] = '0;
      for (int unsigned row = 0; row < 8; row++) begin
        err_grp_sum[grp] += 7'(err_row_cnt[grp*8+row]);
      end
    end
    err_om_sum = '0;
    for (int unsigned idx = 0; idx < K; idx++) err_om_sum += 9'(err_om_q[idx]);
    for (int unsigned e = 0; e < NUM_ERR_EV; e++) begin
      err_first_idx[e] = '0;
      err_any[e]       = 1'b0;
      for (int row = MAX_PORTS - 1; row >= 0; row--) begin
        if (err_raw_q[row][e]) err_first_idx[e] = 6'(row);
        err_any[e] |= err_raw_q[row][e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_grp_cnt_q   <= '0;
      err_om_total_q  <= '0;
      err_any_q       <= '0;
      err_first_idx_q <= '0;
    end else begin
      err_grp_cnt_q   <= err_grp_sum;
      err_om_total_q  <= err_om_sum;
      err_any_q       <= err_any;
      err_first_idx_q <= err_first_idx;
    end
  end

  // Total the errors and pick the first one of the cycle
  always_comb begin
    err_total = 11'(err_om_total_q);
    for (int unsigned grp = 0; grp < 8; grp++) err_total += 11'(err_grp_cnt_q[grp]);
    err_pick_ev  = '0;
    err_pick_idx = '0;
    for (int e = NUM_ERR_EV - 1; e >= 0; e--) begin
      if (err_any_q[e]) begin
        err_pick_ev  = ERR_EV_NUM[e];
        err_pick_idx = err_first_idx_q[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_delta_q   <= '0;
      err_new_vld_q <= 1'b0;
      err_new_ev_q  <= '0;
      err_new_idx_q <= '0;
    end else begin
      err_delta_q   <= err_total;
      err_new_vld_q <= |err_any_q;
      err_new_ev_q  <= err_pick_ev;
      err_new_idx_q <= err_pick_idx;
    end
  end

  // Update error capture and count
  // A clear in the same cycle as an error wins, and the error is applied in
  // the next cycle instead.
  assign err_count_sum = 33'(err_count_q) + 33'(err_delta_q) + 33'(err_pend_delta_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_vld_q        <= 1'b0;
      err_ev_q         <= '0;
      err_idx_q        <= '0;
      err_count_q      <= '0;
      err_pend_delta_q <= '0;
      err_pend_vld_q   <= 1'b0;
      err_pend_ev_q    <= '0;
      err_pend_idx_q   <= '0;
    end else if (err_clear) begin
      err_vld_q        <= 1'b0;
      err_ev_q         <= '0;
      err_idx_q        <= '0;
      err_count_q      <= '0;
      err_pend_delta_q <= err_delta_q;
      err_pend_vld_q   <= err_new_vld_q;
      err_pend_ev_q    <= err_new_ev_q;
      err_pend_idx_q   <= err_new_idx_q;
    end else begin
      err_count_q      <= err_count_sum[32] ? '1 : err_count_sum[31:0];
      err_pend_delta_q <= '0;
      err_pend_vld_q   <= 1'b0;
      if (!err_vld_q) begin
        if (err_pend_vld_q) begin
          err_vld_q <= 1'b1;
          err_ev_q  <= err_pend_ev_q;
          err_idx_q <= err_pend_idx_q;
        end else if (err_new_vld_q) begin
          err_vld_q <= 1'b1;
          err_ev_q  <= err_new_ev_q;
          err_idx_q <= err_new_idx_q;
        end
      end
    end
  end

  // Update interrupt status
  // A write-one-to-clear in the same cycle as a hardware event wins, and the
  // bit is set again in the next cycle.
  assign int_set = int_raw_q | int_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
      int_pend_q   <= '0;
    end else begin
      int_status_q <= ((int_status_q | int_set) & ~int_clear) | int_test;
      int_pend_q   <= int_set & int_clear;
    end
  end

  assign irq_o = |(int_status_q & int_enable_q);

  // Drive the configuration with the documented substitutions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_o   <= '0;
      share_o <= '0;
    end else begin
      // Present a zero cap until every unit has cleared its tables, so that no
      // credit message reaches a port that would still discard it.
      cfg_o.fabric_en <= ctrl_en_q && init_done_q;
      cfg_o.credit_cap <= init_done_q ? credit_cap_q : '0;
      cfg_o.idle_limit       <= !init_done_q ? '0
                              : idle_limit_q < 7'(credit_cap_q >> 1) ? idle_limit_q
                                                                     : 7'(credit_cap_q >> 1);
      cfg_o.idle_ret_time <= idle_ret_time_q;
      cfg_o.credit_hold_time <= credit_hold_time_q;
      cfg_o.thresh_shift <= thresh_shift_q;
      cfg_o.resync_interval <= resync_interval_q == '0 ? 8'd1 : resync_interval_q;
      for (int unsigned c = 0; c < 3; c++) begin
        cfg_o.alloc_weight[c]  <= alloc_weight_q[c*8+:8] == '0 ? 8'd1 : alloc_weight_q[c*8+:8];
        cfg_o.credit_weight[c] <= credit_weight_q[c*8+:8] == '0 ? 8'd1 : credit_weight_q[c*8+:8];
      end
      cfg_o.port_en_in  <= port_en_in_q;
      cfg_o.port_en_out <= port_en_out_q;
      share_o           <= credit_share_q;
    end
  end

`ifndef SYNTHESIS
  // The transfer completes exactly once per access
  a_ready_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |=> !pready_o)
  else $error("msf_regs: pready held for two cycles");

  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i)
  else $error("msf_regs: pready outside an access phase");

  a_stat_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stat_vld_i |-> state_q == APB_STAT)
  else $error("msf_regs: statistics answer without a request");

  a_err_count_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_clear |=> err_pend_delta_q == $past(
      err_delta_q
  ))
  else $error("msf_regs: error count lost at a clear");
`endif

endmodule
