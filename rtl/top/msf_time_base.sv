// Time base register

module msf_time_base
  import msf_pkg::*;
#(
    parameter tb_t RESET = '0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  tb_t  tb_i,
    output tb_t  tb_o
);

  tb_t tb_q;

  // Take the value of the level above
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_q <= RESET;
    end else begin
      tb_q <= tb_i;
    end
  end

  assign tb_o = tb_q;

endmodule
