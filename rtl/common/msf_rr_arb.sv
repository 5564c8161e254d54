// Round-robin arbiter

module msf_rr_arb
  import msf_pkg::*;
#(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = N > 1 ? $clog2(N) : 1
) (
    input  logic             clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [    N-1:0] req_i,
    input  logic             adv_i,
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] idx_o,
    output logic             vld_o
);

  localparam logic [IDX_W-1:0] LastIdx = IDX_W'(N - 1);
  localparam int unsigned SPAN = 1 << IDX_W;

  logic [IDX_W-1:0] ptr_q;
  logic [    N-1:0] upper;
  logic [    N-1:0] req_upper;
  logic [IDX_W-1:0] idx_all;
  logic [IDX_W-1:0] idx_upper;
  logic             any_all;
  logic             any_upper;

  // Find the lowest set bit in log2(N) levels of 2:1 selects
  function automatic logic [IDX_W:0] lowest(input logic [N-1:0] bits);
    logic [SPAN-1:0]            any;
    logic [SPAN-1:0][IDX_W-1:0] idx;
    any = SPAN'(bits);
    for (int i = 0; i < SPAN; i++) idx[i] = IDX_W'(i);
    for (int span = 1; span < SPAN; span = span * 2) begin
      for (int i = 0; i < SPAN; i = i + 2 * span) begin
        if (!any[i]) idx[i] = idx[i+span];
        any[i] = any[i] | any[i+span];
      end
    end
    return {any[0], idx[0]};
  endfunction

  // Requests at or above the pointer go first
  assign upper = {N{1'b1}} << ptr_q;

  assign req_upper = req_i & upper;

  // Search with and without the pointer side by side
  assign {any_all, idx_all}     = lowest(req_i);
  assign {any_upper, idx_upper} = lowest(req_upper);

  assign idx_o = any_upper ? idx_upper : idx_all;

  always_comb begin
    gnt_o = '0;
    if (any_all) gnt_o[idx_o] = 1'b1;
  end

  assign vld_o = |req_i;

  // Move past the winner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (adv_i && vld_o) begin
      ptr_q <= (idx_o == LastIdx) ? '0 : idx_o + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("msf_rr_arb: grant not one-hot");

  a_gnt_in_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("msf_rr_arb: grant without request");

  a_gnt_if_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vld_o == (gnt_o != '0))
  else $error("msf_rr_arb: request left without grant");

  a_ptr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ptr_q) < N)
  else $error("msf_rr_arb: pointer out of range");
`endif

endmodule
