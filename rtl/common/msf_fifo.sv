// Flop FIFO with show-ahead head

module msf_fifo
  import msf_pkg::*;
#(
    parameter  type         T       = logic                         [31:0],
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = DEPTH > 1 ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic               push_i,
    input  T                   data_i,
    output logic               full_o,
    input  logic               pop_i,
    output T                   data_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam logic [PTR_W-1:0] LastPtr = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FullCount = COUNT_W'(DEPTH);

  T                   store_q  [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Store the pushed entry
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      store_q[wr_ptr_q] <= data_i;
    end
  end

  assign data_o  = store_q[rd_ptr_q];
  assign full_o  = (count_q == FullCount);
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && full_o))
  else $error("msf_fifo: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i && empty_o))
  else $error("msf_fifo: pop while empty");

  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, pop_i}))
  else $error("msf_fifo: unknown control");

  a_ptr_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_ptr_q == rd_ptr_q) == (empty_o || full_o))
  else $error("msf_fifo: pointers disagree with count %0d", count_q);
`endif

endmodule
