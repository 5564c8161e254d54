// Model of the fakeram7_256x256 macro

module fakeram7_256x256 #(
    localparam int unsigned WIDTH  = 256,
    localparam int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  msf_macro_sram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
