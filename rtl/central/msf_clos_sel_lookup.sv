// Clos crossbar select lookup

module msf_clos_sel_lookup #(
    parameter int unsigned PORTS = 8,
    parameter int unsigned SLOTS = 64,
    localparam int unsigned SEL_W = PORTS > 1 ? $clog2(PORTS) : 1,
    localparam int unsigned COUNT_W = $clog2(2 * SLOTS),
    parameter logic [SLOTS-1:0][PORTS-1:0][SEL_W-1:0] TABLE = '0,
    parameter logic [COUNT_W-1:0] START = '0,
    parameter logic [COUNT_W-1:0] SOURCE_START = '0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [COUNT_W-1:0]            count_i,
    output logic [COUNT_W-1:0]            count_o,
    output logic [  PORTS-1:0][SEL_W-1:0] sel_o
);

  // The register holds the select of the cycle before the counted one
  localparam logic [COUNT_W-1:0] LAST = START - 1'b1;

  // count_i shows SOURCE_START in the first cycle after reset and count_q
  // shows START, so the step covers the offset and the register's own cycle
  localparam logic [COUNT_W-1:0] STEP = START - SOURCE_START + 1'b1;

  logic [COUNT_W-1:0] count_q;
  logic [PORTS-1:0][SEL_W-1:0] sel_q;

  // Reload the count from the source in every cycle
  // The count is never advanced from its own value, so a register that
  // leaves reset late or takes an upset is right again one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= START;
    end else begin
      count_q <= count_i + STEP;
    end
  end

  assign count_o = count_q;

  // Look up the select of the counted cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= TABLE[LAST[COUNT_W-1:1]];
    end else begin
      sel_q <= TABLE[count_q[COUNT_W-1:1]];
    end
  end

  assign sel_o = sel_q;

`ifndef SYNTHESIS
  // Elaboration checks
  initial begin
    if (SLOTS < 2 || (SLOTS & (SLOTS - 1)) != 0) begin
      $fatal(1, "msf_clos_sel_lookup: SLOTS must be a power of two of at least 2");
    end
  end
`endif

endmodule
