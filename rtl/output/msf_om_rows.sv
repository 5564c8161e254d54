// Free rows of one output-module bank

module msf_om_rows
  import msf_pkg::*;
#(
    parameter cfg_t CFG = CFG_64,
    parameter  int unsigned ROWS   = CFG.om_bank_rows > (CFG.n * CFG.credit_cap_max + CFG.om_banks - 2 * CFG.m + 1) /
        (CFG.om_banks - CFG.m + 1) ? CFG.om_bank_rows :
        (CFG.n * CFG.credit_cap_max + CFG.om_banks - 2 * CFG.m + 1) / (CFG.om_banks - CFG.m + 1),
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1,
    localparam int unsigned FREE_W = $clog2(ROWS + 1),
    localparam int unsigned CHK_W = secded_chk_w(ROW_W),
    localparam int unsigned CW_W = ROW_W + CHK_W
) (
    input  logic             clk_i,
    // Assertions sample rst_ni through disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Row appears on row_o in the cycle after pop_i
    input  logic             pop_i,
    output logic [ROW_W-1:0] row_o,
    output logic             corr_o,
    output logic             fatal_o,
    input  logic             push_i,
    input  logic [ROW_W-1:0] push_row_i
);

  localparam logic [ROW_W-1:0] LastPtr = ROW_W'(ROWS - 1);

  logic [FREE_W-1:0] fresh_q;
  logic [FREE_W-1:0] recycled_q;
  logic [FREE_W-1:0] free_q;
  logic [ ROW_W-1:0] head_q;
  logic [ ROW_W-1:0] tail_q;
  logic              from_ram_q;
  logic              popped_q;
  logic [ ROW_W-1:0] fresh_row_q;
  logic              take_ram;
  logic [  CW_W-1:0] push_cw;
  logic [  CW_W-1:0] pop_cw;
  logic [ ROW_W-1:0] ram_row;
  logic              ram_corr;
  logic              ram_uncorr;

  // Rows never handed out come from a counter, so no initial fill is needed
  assign take_ram = pop_i && (recycled_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q     <= '0;
      recycled_q  <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      from_ram_q  <= 1'b0;
      popped_q    <= 1'b0;
      fresh_row_q <= '0;
      free_q      <= FREE_W'(ROWS);
    end else begin
      popped_q   <= pop_i;
      from_ram_q <= take_ram;
      if (pop_i && !take_ram) begin
        fresh_row_q <= ROW_W'(fresh_q);
        fresh_q     <= fresh_q + FREE_W'(1);
      end
      if (take_ram) begin
        head_q <= (head_q == LastPtr) ? '0 : head_q + ROW_W'(1);
      end
      if (push_i) begin
        tail_q <= (tail_q == LastPtr) ? '0 : tail_q + ROW_W'(1);
      end
      recycled_q <= recycled_q + FREE_W'(push_i) - FREE_W'(take_ram);
      free_q     <= free_q + FREE_W'(push_i) - FREE_W'(pop_i);
    end
  end

  // Recycled rows under SECDED
  msf_secded_enc #(
      .DATA_W(ROW_W)
  ) u_enc (
      .data_i(push_row_i),
      .cw_o  (push_cw)
  );

  // Launch the write data on the rising edge
  // It is push_row_i through the check encoder, and the row arrives from the
  // control block too late in the cycle for a falling-edge flop.
  msf_ram_1r1w #(
      .WIDTH     (CW_W),
      .DEPTH     (ROWS),
      .WDATA_FALL(1'b0),
      .WADDR_FALL(1'b1),
      .WEN_FALL  (1'b0)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (take_ram),
      .raddr_i(head_q),
      .rdata_o(pop_cw),
      .we_i   (push_i),
      .waddr_i(tail_q),
      .wdata_i(push_cw)
  );

  msf_secded_dec #(
      .DATA_W(ROW_W)
  ) u_dec (
      .cw_i    (pop_cw),
      .data_o  (ram_row),
      .corr_o  (ram_corr),
      .uncorr_o(ram_uncorr)
  );

  assign row_o   = from_ram_q ? ram_row : fresh_row_q;
  assign corr_o  = from_ram_q && ram_corr;
  assign fatal_o = from_ram_q && ram_uncorr;

`ifndef SYNTHESIS
  a_pop_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> free_q != '0)
  else $error("msf_om_rows: pop with no free row");

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> free_q < FREE_W'(ROWS) || pop_i)
  else $error("msf_om_rows: push beyond the bank size");

  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_q == recycled_q + (FREE_W'(ROWS) - fresh_q))
  else $error("msf_om_rows: free count %0d out of step", free_q);

  a_row_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) popped_q |-> !$isunknown(row_o))
  else $error("msf_om_rows: popped row unknown");
`endif

endmodule
