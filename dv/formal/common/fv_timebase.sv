// Proof reset and time base

module fv_timebase
  import msf_pkg::*;
(
    input  logic                  clk_i,
    input  logic [SLOT_W_MAX-1:0] start_i,
    output logic                  rst_no,
    output tb_t                   tb_o
);

  // Hold reset for the first three cycles
  logic [1:0] reset_cnt_q = '0;

  always_ff @(posedge clk_i) begin
    if (reset_cnt_q != 2'd3) reset_cnt_q <= reset_cnt_q + 2'd1;
  end

  assign rst_no = reset_cnt_q == 2'd3;

  // Count slots from the start slot
  always_ff @(posedge clk_i) begin
    if (!rst_no) begin
      tb_o.slot <= start_i;
      tb_o.ph   <= 1'b0;
    end else begin
      tb_o.ph <= !tb_o.ph;
      if (tb_o.ph) tb_o.slot <= tb_o.slot + 1'b1;
    end
  end

endmodule
