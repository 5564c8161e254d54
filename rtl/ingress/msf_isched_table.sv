// Scheduler state table

module msf_isched_table
  import msf_pkg::*;
#(
    parameter  int unsigned WIDTH  = 12,
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned READS  = 1,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [ READS-1:0]             re_i,
    input  logic [ READS-1:0][ADDR_W-1:0] raddr_i,
    output logic [ READS-1:0][ WIDTH-1:0] rdata_o,
    input  logic                          we_i,
    input  logic [ADDR_W-1:0]             waddr_i,
    input  logic [ WIDTH-1:0]             wdata_i
);

  logic [READS-1:0][WIDTH-1:0] ram_rdata;
  logic [READS-1:0]            fwd_q;
  logic [WIDTH-1:0]            fwd_data_q;

  // One RAM copy per read port, all written alike
  for (genvar r = 0; r < READS; r++) begin : g_copy
    msf_ram_1r1w #(
        .WIDTH     (WIDTH),
        .DEPTH     (DEPTH),
        .WDATA_FALL(1'b1),
        .WADDR_FALL(1'b1),
        .WEN_FALL  (1'b0)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (re_i[r]),
        .raddr_i(raddr_i[r]),
        .rdata_o(ram_rdata[r]),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i)
    );

    // Forward a write of the read cycle, which the RAM returns as old data
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fwd_q[r] <= 1'b0;
      end else if (re_i[r]) begin
        fwd_q[r] <= we_i && (waddr_i == raddr_i[r]);
      end
    end

    assign rdata_o[r] = fwd_q[r] ? fwd_data_q : ram_rdata[r];
  end

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      fwd_data_q <= wdata_i;
    end
  end

endmodule
