// Two-port RAM, one read and one write

module msf_ram_1r1w
  import msf_pkg::*;
#(
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned DEPTH      = 64,
    parameter  bit          WDATA_FALL = 1'b1,
    parameter  bit          WADDR_FALL = 1'b1,
    parameter  bit          WEN_FALL   = 1'b0,
    localparam int unsigned ADDR_W     = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  // Build arrays of MinMacroBits or more from the PDK register files in layout.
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
    localparam int unsigned MacroDepth = DEPTH <= 32 ? 32 : DEPTH <= 64 ? 64 : 128;
    localparam int unsigned MacroWidth = DEPTH <= 32 ? 46 : 64;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;

    logic [           RowW-1:0]                      read_row;
    logic [           RowW-1:0]                      write_row;
    logic [           RowW-1:0]                      read_row_q;
    logic [     MacroAddrW-1:0]                      macro_raddr;
    logic [     MacroAddrW-1:0]                      macro_waddr;
    logic [Cols*MacroWidth-1:0]                      wdata_wide;
    logic [           Rows-1:0][Cols*MacroWidth-1:0] rdata_wide;

    assign macro_raddr = MacroAddrW'(raddr_i);
    assign macro_waddr = MacroAddrW'(waddr_i);
    assign wdata_wide  = (Cols * MacroWidth)'(wdata_i);

    // Take the row from the upper address bits
    if (Rows > 1) begin : g_rows
      assign read_row  = raddr_i[ADDR_W-1:MacroAddrW];
      assign write_row = waddr_i[ADDR_W-1:MacroAddrW];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // Launch each group of write pins on the edge its parameter picks
    // The clock tree reaches the macro clock pins up to 120 ps after the
    // flops that drive them, so a pin launched on the rising edge straight
    // from a flop or a port misses hold. A falling-edge flop moves its pins
    // half a cycle away from the macro edge, but leaves only half a cycle for
    // the logic in front of it. The word is written at the same rising edge
    // either way.
    logic [           Rows-1:0] wen_row;
    logic [           Rows-1:0] wen_macro;
    logic [     MacroAddrW-1:0] waddr_macro;
    logic [Cols*MacroWidth-1:0] wdata_macro;

    for (genvar r = 0; r < Rows; r++) begin : g_wen
      assign wen_row[r] = we_i && write_row == RowW'(r);
    end

    if (WEN_FALL) begin : g_wen_fall
      always_ff @(negedge clk_i) begin
        wen_macro <= wen_row;
      end
    end else begin : g_wen_rise
      assign wen_macro = wen_row;
    end

    if (WADDR_FALL) begin : g_waddr_fall
      always_ff @(negedge clk_i) begin
        waddr_macro <= macro_waddr;
      end
    end else begin : g_waddr_rise
      assign waddr_macro = macro_waddr;
    end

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
        if (MacroDepth == 32) begin : g_d32
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (re_i && read_row == RowW'(r)),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_wide[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wen_macro[r]),
              .waddr_in (waddr_macro),
              .wdata_in (wdata_macro[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (MacroDepth == 64) begin : g_d64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (re_i && read_row == RowW'(r)),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_wide[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wen_macro[r]),
              .waddr_in (waddr_macro),
              .wdata_in (wdata_macro[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_d128
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (re_i && read_row == RowW'(r)),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_wide[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (wen_macro[r]),
              .waddr_in (waddr_macro),
              .wdata_in (wdata_macro[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    // Select the row of the last read
    // The select has no reset, like the read data it steers, and a
    // register file that is not read holds its output.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = rdata_wide[read_row_q][WIDTH-1:0];
  end else begin : g_flops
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
