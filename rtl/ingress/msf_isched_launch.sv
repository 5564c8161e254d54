// Scheduler dequeue and launch

module msf_isched_launch
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG       = CFG_64,
    parameter  type         link_t    = msf_pkg::link_t,
    parameter  type         voq_evt_t = msf_pkg::voq_evt_t,
    parameter  type         deq_rsp_t = msf_pkg::deq_rsp_t,
    localparam int unsigned P         = CFG.n * CFG.k,
    localparam int unsigned NV        = P * NUM_CLS,
    localparam int unsigned VI_W      = $clog2(NV),
    localparam int unsigned K_W       = CFG.k > 1 ? $clog2(CFG.k) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic     [PORT_W-1:0] port_idx_i,
    input  logic                  ph_i,
    // Pick of the slot, valid in phase 1
    input  logic                  pick_vld_i,
    input  logic                  pick_found_i,
    input  logic     [   K_W-1:0] pick_om_i,
    input  logic     [ CLS_W-1:0] pick_cls_i,
    input  logic     [  VI_W-1:0] pick_voq_i,
    output voq_evt_t              deq_o,
    input  deq_rsp_t              deq_i,
    output link_t                 launch_o,
    // Credit of a cell that came back with a bad status, valid in phase 1
    output logic                  ret_vld_o,
    output logic     [  VI_W-1:0] ret_voq_o,
    output logic                  void_o
);

  // Slots from the pick to the dequeue response
  localparam int unsigned WAIT = DEQ_LAT + 1;

  typedef struct packed {
    logic             vld;
    logic             found;
    logic [K_W-1:0]   om;
    logic [CLS_W-1:0] cls;
    logic [VI_W-1:0]  voq;
  } pend_t;

  logic ph;
  assign ph = ph_i;

  pend_t    [ WAIT-1:0] pend_q;
  pend_t                due;
  voq_evt_t             deq_q;

  logic                 rsp_ok;
  logic                 cur_vld_q;
  logic                 cur_void_q;
  logic                 ret_vld_q;
  logic     [  K_W-1:0] cur_om_q;
  logic     [CLS_W-1:0] cur_cls_q;
  logic     [ VI_W-1:0] cur_voq_q;
  link_t                beat_q;
  logic     [      1:0] unused_beat_flags;

  route_t               void_route;
  meta_t                void_meta;
  hdr_t                 void_hdr;
  link_t                launch_d;
  link_t                launch_q;
  logic                 void_q;

  // Issue the dequeue for the slot after the pick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deq_q  <= '0;
      pend_q <= '0;
    end else if (ph) begin
      deq_q.vld <= pick_found_i;
      deq_q.voq <= VOQ_W'(pick_voq_i);
      pend_q[0] <= '{
          vld: pick_vld_i,
          found: pick_found_i,
          om: pick_om_i,
          cls: pick_cls_i,
          voq: pick_voq_i
      };
      for (int unsigned s = 1; s < WAIT; s++) begin
        pend_q[s] <= pend_q[s-1];
      end
    end
  end

  assign deq_o = deq_q;
  assign due = pend_q[WAIT-1];

  // Check the first beat of the response in phase 0
  assign rsp_ok = deq_i.lnk.vld && deq_i.lnk.sop && deq_i.status == DEQ_OK;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_vld_q  <= 1'b0;
      cur_void_q <= 1'b0;
      cur_om_q   <= '0;
      cur_cls_q  <= '0;
      cur_voq_q  <= '0;
    end else if (!ph) begin
      cur_vld_q  <= due.vld;
      cur_void_q <= due.vld && !(due.found && rsp_ok);
      cur_om_q   <= due.om;
      cur_cls_q  <= due.cls;
      cur_voq_q  <= due.voq;
    end
  end

  // Flag the return in phase 1 from a flop of its own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_vld_q <= 1'b0;
    end else begin
      ret_vld_q <= !ph && due.found && !rsp_ok;
    end
  end

  assign ret_vld_o = ret_vld_q;
  assign ret_voq_o = cur_voq_q;

  always_ff @(posedge clk_i) begin
    beat_q <= deq_i.lnk;
  end

  assign unused_beat_flags = {beat_q.vld, beat_q.sop};

  // Build the void header
  always_comb begin
    void_route     = '0;
    void_route.vd  = 1'b1;
    void_route.dst = PORT_W'(32'(cur_om_q) * CFG.n);
    void_route.src = port_idx_i;
    void_route.cls = cur_cls_q;
    void_meta      = '0;
  end

  msf_hdr_enc u_void_enc (
      .route_i(void_route),
      .meta_i (void_meta),
      .hdr_o  (void_hdr)
  );

  // Drive the launch one slot after the response
  always_comb begin
    launch_d = '0;
    if (cur_vld_q) begin
      launch_d.vld  = 1'b1;
      launch_d.sop  = ph;
      launch_d.hdr  = cur_void_q ? (ph ? void_hdr : '0) : beat_q.hdr;
      launch_d.beat = cur_void_q ? '0 : beat_q.beat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q <= '0;
      void_q   <= 1'b0;
    end else begin
      launch_q <= launch_d;
      void_q   <= ph && cur_vld_q && cur_void_q;
    end
  end

  assign launch_o = launch_q;
  assign void_o   = void_q;

`ifndef SYNTHESIS
  msf_link_check u_link_check (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .vld_i (launch_o.vld),
      .sop_i (launch_o.sop)
  );

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ph && deq_i.lnk.vld |-> due.found)
  else $error("msf_isched_launch: dequeue response without a request");

  a_rsp_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ph && due.found |-> deq_i.lnk.vld)
  else $error("msf_isched_launch: dequeue request without a response");

  a_rsp_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !ph && due.found && rsp_ok |=> deq_i.lnk.vld && !deq_i.lnk.sop)
  else $error("msf_isched_launch: second beat missing");

  a_one_void_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) void_q |=> !void_q)
  else $error("msf_isched_launch: void counted twice");
`endif

endmodule
