// Cell link checker

module msf_link_check
  import msf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic vld_i,
    input logic sop_i
);

`ifndef SYNTHESIS
  a_cell_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vld_i && sop_i |=> vld_i && !sop_i)
  else $error("%m: first beat without a second");

  a_cell_follow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vld_i && !sop_i |-> $past(vld_i && sop_i))
  else $error("%m: second beat without a first");
`endif

endmodule
