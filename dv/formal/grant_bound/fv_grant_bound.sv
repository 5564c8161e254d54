// Allocator grant bound proof wrapper

module fv_grant_bound
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG         = CFG_PROOF,
    // Slots within which a pair that stays launchable must be granted
    parameter  int unsigned GRANT_BOUND = 4 * CFG_PROOF.k * CFG_PROOF.m,
    localparam int unsigned K           = CFG.k,
    localparam int unsigned P           = CFG.n * CFG.k,
    localparam int unsigned PORT_B      = $clog2(P),
    localparam int unsigned J_B         = $clog2(CFG.k),
    localparam int unsigned CNT_B       = K * NUM_CLS * 4,
    localparam int unsigned FREE_W      = P * CNT_B + 24 + PORT_B + J_B + CLS_W
) (
    input logic              clk_i,
    input logic [FREE_W-1:0] free_i
);

  localparam int unsigned WAIT_W = $clog2(GRANT_BOUND + 1);

  typedef logic [SLOT_W_MAX-1:0] slot_t;

  // Split the free inputs
  cnt_rpt_t [P-1:0] cnt;
  logic [2:0][7:0] weight;
  logic [PORT_B-1:0] watch_port_in;
  logic [J_B-1:0] watch_om_in;
  logic [CLS_W-1:0] watch_cls_in;

  always_comb begin
    cnt = '0;
    for (int x = 0; x < P; x++) begin
      for (int j = 0; j < K; j++) begin
        for (int c = 0; c < NUM_CLS; c++) cnt[x][j][c] = free_i[(x*K+j)*NUM_CLS*4+c*4+:4];
      end
    end
    weight        = free_i[P*CNT_B+:24];
    watch_port_in = free_i[P*CNT_B+24+:PORT_B];
    watch_om_in   = free_i[P*CNT_B+24+PORT_B+:J_B];
    watch_cls_in  = free_i[P*CNT_B+24+PORT_B+J_B+:CLS_W];
  end

  // Reset for the first cycles, then a free-running time base
  logic  [1:0] reset_cnt_q = '0;
  logic        rst_n;
  slot_t       slot_q;
  logic        ph_q;
  tb_t         tb;

  always_ff @(posedge clk_i) begin
    if (reset_cnt_q != 2'd3) reset_cnt_q <= reset_cnt_q + 2'd1;
  end

  assign rst_n = reset_cnt_q == 2'd3;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      slot_q <= '0;
      ph_q   <= 1'b0;
    end else begin
      ph_q <= !ph_q;
      if (ph_q) slot_q <= slot_q + 1'b1;
    end
  end

  assign tb.slot = slot_q;
  assign tb.ph   = ph_q;

  // Hold the class weights from reset on, as the registers do in operation
  logic [2:0][7:0] weight_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) weight_q <= weight;
  end

  grant_t [P-1:0] grant;

  // verilator lint_off PINCONNECTEMPTY
  msf_slot_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .tb_i      (tb),
      .weight_i  (weight_q),
      .cnt_i     (cnt),
      .grant_o   (grant),
      .occ_o     (),
      .occ_slot_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Watched (port, OM, class), chosen freely at reset
  logic [PORT_B-1:0] watch_port_q;
  logic [J_B-1:0] watch_om_q;
  logic [CLS_W-1:0] watch_cls_q;
  logic [WAIT_W-1:0] wait_q;
  logic launchable;
  logic granted;

  // A pair is launchable while its report holds a credited cell of a flow
  // that is not held
  assign launchable = cnt[watch_port_q][watch_om_q][watch_cls_q].cells != '0 &&
      cnt[watch_port_q][watch_om_q][watch_cls_q].flows != '0;
  assign granted = grant[watch_port_q].vld && J_B'(grant[watch_port_q].om) == watch_om_q &&
      grant[watch_port_q].cls == watch_cls_q;

  // Count the slots the pair has waited since it became launchable
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      watch_port_q <= watch_port_in;
      watch_om_q   <= watch_om_in;
      watch_cls_q  <= watch_cls_in;
      wait_q       <= '0;
    end else if (ph_q) begin
      if (granted || !launchable) wait_q <= '0;
      else if (32'(wait_q) < GRANT_BOUND) wait_q <= wait_q + 1'b1;
    end
  end

  // Check the one-expression form
  a_grant_bound :
  assert property (@(posedge clk_i) !rst_n || 32'(wait_q) < GRANT_BOUND);

`ifndef FORMAL
  // Check the concurrent form in simulation
  c_grant_bound :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ph_q && launchable && !granted |=> 32'(wait_q) < GRANT_BOUND);
`endif

endmodule
