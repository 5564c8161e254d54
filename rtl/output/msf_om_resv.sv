// Output module read reservations of a group of banks

module msf_om_resv
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG        = CFG_64,
    parameter  int unsigned PLAN_W     = 8,
    parameter  int unsigned FIRST_BANK = 0,
    parameter  int unsigned NUM_BANKS  = CFG.om_banks / 2,
    parameter  int unsigned WINDOW     = CFG.credit_cap_max + 2 * CFG.m + 4 + 4 * CFG.k,
    localparam int unsigned LANES      = CFG.m,
    localparam int unsigned BANKS      = CFG.om_banks,
    localparam int unsigned WRITE_REL  = 2,
    localparam int unsigned EARLIEST   = 4
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  tb_t                                 tb_i,
    // Lead of each plan of slot A over its earliest read slot A + 4, valid in
    // phase 1 of slot A and looked up in phase 0 of slot A + 1
    input  logic [    LANES-1:0][   PLAN_W-1:0] lead_i,
    // Picks, valid in phase 1 of slot A + 2 and recorded at its end
    input  logic [    LANES-1:0]                pick_vld_i,
    input  logic [    LANES-1:0][    BANKS-1:0] pick_sel_i,
    input  logic [    LANES-1:0]                pick_second_i,
    input  logic [    LANES-1:0][   PLAN_W-1:0] pick_plan_i,
    // Lookup results in phase 0 of slot A + 1
    output logic [    LANES-1:0][NUM_BANKS-1:0] busy_o,
    output logic [NUM_BANKS-1:0]                write_busy_o
);

  typedef logic [PLAN_W-1:0] plan_t;
  typedef logic [WINDOW-1:0] row_t;

  // Column c of a bank's row stands for the read slot now + c
  row_t [NUM_BANKS-1:0] resv_q;

  logic slot_end;
  plan_t slot_now;

  assign slot_end = tb_i.ph;
  assign slot_now = tb_i.slot[PLAN_W-1:0];

  // Keep each plan as its distance from the next slot
  plan_t [LANES-1:0] rel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_q <= '0;
    end else if (slot_end) begin
      for (int a = 0; a < LANES; a++) begin
        rel_q[a] <= lead_i[a] + plan_t'(EARLIEST - 1);
      end
    end
  end

  // Look up each lane's plan and the write slot
  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        busy_o[a][b] = (32'(rel_q[a]) < WINDOW) ? resv_q[b][rel_q[a]] : 1'b0;
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      write_busy_o[b] = resv_q[b][WRITE_REL];
    end
  end

  // Record the picks and slide the window by one slot
  row_t [NUM_BANKS-1:0] mark;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      plan_t first_plan;
      plan_t second_plan;
      logic  first_vld;
      logic  second_vld;
      first_plan  = '0;
      second_plan = '0;
      first_vld   = 1'b0;
      second_vld  = 1'b0;
      for (int a = 0; a < LANES; a++) begin
        if (pick_vld_i[a] && pick_sel_i[a][FIRST_BANK+b]) begin
          if (pick_second_i[a]) begin
            second_vld  = 1'b1;
            second_plan = second_plan | pick_plan_i[a];
          end else begin
            first_vld  = 1'b1;
            first_plan = first_plan | pick_plan_i[a];
          end
        end
      end
      first_plan  = first_plan - slot_now;
      second_plan = second_plan - slot_now;
      for (int c = 0; c < WINDOW; c++) begin
        mark[b][c] = (first_vld && first_plan == plan_t'(c)) ||
            (second_vld && second_plan == plan_t'(c));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= '0;
    end else if (slot_end) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        resv_q[b] <= (resv_q[b] | mark[b]) >> 1;
      end
    end
  end

`ifndef SYNTHESIS
  // A bank takes one write in phase 0 and one in phase 1
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_chk
    logic [LANES-1:0] users;

    always_comb begin
      for (int a = 0; a < LANES; a++) users[a] = pick_vld_i[a] && pick_sel_i[a][FIRST_BANK+b];
    end

    a_two_picks :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_end |-> $countones(users) <= 2)
    else $error("msf_om_resv: more than two picks in bank %0d", FIRST_BANK + b);
  end

  for (genvar a = 0; a < LANES; a++) begin : g_lane_chk
    a_plan_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_end && pick_vld_i[a] |->
        32'(plan_t'(pick_plan_i[a] - slot_now)) < WINDOW &&
        pick_plan_i[a] != slot_now)
    else $error("msf_om_resv: lane %0d plan outside the window", a);
  end
`endif

endmodule
