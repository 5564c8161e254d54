// Two-port RAM, one read and one write

module msf_ram_1r1w
  import msf_pkg::*;
#(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Read before write
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
  end

`ifndef SYNTHESIS
  // Check from the second clock edge on
  // A reset that is already low when simulation starts reaches the driving
  // logic only at the first edge, so the controls are random before it.
  a_ctrl_known :
  assert property (@(posedge clk_i) 1'b1 |=> !$isunknown({re_i, we_i}))
  else $error("msf_ram_1r1w: unknown control");

  a_raddr_range :
  assert property (@(posedge clk_i) 1'b1 ##1 re_i |-> !$isunknown(raddr_i) && 32'(raddr_i) < DEPTH)
  else $error("msf_ram_1r1w: read address %0d out of range", raddr_i);

  a_waddr_range :
  assert property (@(posedge clk_i) 1'b1 ##1 we_i |-> !$isunknown(waddr_i) && 32'(waddr_i) < DEPTH)
  else $error("msf_ram_1r1w: write address %0d out of range", waddr_i);
`endif

endmodule
