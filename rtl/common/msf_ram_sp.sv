// Single-port RAM

module msf_ram_sp
  import msf_pkg::*;
#(
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned DEPTH      = 64,
    parameter  bit          WDATA_FALL = 1'b1,
    localparam int unsigned ADDR_W     = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Build arrays of MinMacroBits or more from the PDK macros in layout.
  // A flop array of a few thousand bits, with its read multiplexer, costs
  // more cells than a leaf block can afford. Simulation keeps the
  // behavioural array for every size, and so do the proofs, because only
  // the synthesis and layout scripts define MSF_RAM_MACROS.
`ifdef MSF_RAM_MACROS
  localparam int unsigned MinMacroBits = 1024;
  localparam bit UseMacro = WIDTH * DEPTH >= MinMacroBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    localparam int unsigned MacroDepth = DEPTH <= 64 ? 64 : 256;
    localparam int unsigned MacroWidth = 256;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;

    logic [           RowW-1:0]                      row;
    logic [           RowW-1:0]                      read_row_q;
    logic [     MacroAddrW-1:0]                      macro_addr;
    logic [Cols*MacroWidth-1:0]                      wdata_wide;
    logic [           Rows-1:0][Cols*MacroWidth-1:0] rdata_wide;

    assign macro_addr = MacroAddrW'(addr_i);
    assign wdata_wide = (Cols * MacroWidth)'(wdata_i);

    // Take the row from the upper address bits
    if (Rows > 1) begin : g_rows
      assign row = addr_i[ADDR_W-1:MacroAddrW];
    end else begin : g_one_row
      assign row = '0;
    end

    // Launch the write data on the edge WDATA_FALL picks
    // The clock tree reaches the macro clock pins up to 120 ps after the
    // flops that drive them, so write data launched on the rising edge
    // straight from a flop misses hold. A falling-edge flop moves the data
    // half a cycle away from the macro edge, but leaves only half a cycle for
    // the logic in front of it. The address, chip enable and write enable
    // are shared with the read and always launch on the rising edge.
    logic [Cols*MacroWidth-1:0] wdata_macro;

    if (WDATA_FALL) begin : g_wdata_fall
      always_ff @(negedge clk_i) begin
        wdata_macro <= wdata_wide;
      end
    end else begin : g_wdata_rise
      assign wdata_macro = wdata_wide;
    end

    // Tile the array by rows and columns
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (MacroDepth == 64) begin : g_d64
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (en_i && row == RowW'(r)),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_macro[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_wide[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_d256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (en_i && row == RowW'(r)),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_macro[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_wide[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Select the row of the last read
    // The select has no reset, like the read data it steers, and a
    // macro that is not read holds its output.
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign rdata_o = rdata_wide[read_row_q][WIDTH-1:0];
  end else begin : g_flops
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
