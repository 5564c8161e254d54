// Single-port RAM

module msf_ram_sp
  import msf_pkg::*;
#(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write or read one word
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem[addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  // Check from the second clock edge on
  // A reset that is already low when simulation starts reaches the driving
  // logic only at the first edge, so the controls are random before it.
  a_en_known :
  assert property (@(posedge clk_i) 1'b1 |=> !$isunknown(en_i))
  else $error("msf_ram_sp: unknown enable");

  a_ctrl_known :
  assert property (@(posedge clk_i) 1'b1 ##1 en_i |-> !$isunknown({we_i, addr_i}))
  else $error("msf_ram_sp: unknown control");

  a_addr_range :
  assert property (@(posedge clk_i) 1'b1 ##1 en_i |-> 32'(addr_i) < DEPTH)
  else $error("msf_ram_sp: address %0d out of range", addr_i);
`endif

endmodule
