// Output module buffer slice

module msf_om_slice
  import msf_pkg::*;
#(
    parameter cfg_t CFG = CFG_64,
    parameter int unsigned WIDTH = WORD_CW_W / 2,
    parameter bit LATE = 1'b0,
    parameter  int unsigned ROWS   = CFG.om_bank_rows > (CFG.n * CFG.credit_cap_max + CFG.om_banks - 2 * CFG.m + 1) /
        (CFG.om_banks - CFG.m + 1) ? CFG.om_bank_rows :
        (CFG.n * CFG.credit_cap_max + CFG.om_banks - 2 * CFG.m + 1) / (CFG.om_banks - CFG.m + 1),
    localparam int unsigned LANES = CFG.m,
    localparam int unsigned OUTS = CFG.n,
    localparam int unsigned BANKS = CFG.om_banks,
    localparam int unsigned LANE_W = LANES > 1 ? $clog2(LANES) : 1,
    localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1,
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         slot_end_i,
    // Lane bits, phase 0 of slot A, or phase 1 when LATE is set
    input  logic [LANES-1:0][ WIDTH-1:0] in_i,
    input  logic [BANKS-1:0]             wr_en_i,
    input  logic [BANKS-1:0][ ROW_W-1:0] wr_row_i,
    input  logic [BANKS-1:0][LANE_W-1:0] wr_lane_i,
    input  logic [BANKS-1:0]             rd_en_i,
    input  logic [BANKS-1:0][ ROW_W-1:0] rd_row_i,
    input  logic [ OUTS-1:0]             rd_out_vld_i,
    input  logic [ OUTS-1:0][BANK_W-1:0] rd_out_bank_i,
    // Read bits per output in phase 0 of slot R + 1, and their valid flags
    // from phase 1 of slot R + 1
    output logic [ OUTS-1:0]             raw_vld_o,
    output logic [ OUTS-1:0][ WIDTH-1:0] raw_o
);

  localparam int unsigned WRITE_DELAY = 3;

  logic slot_end;
  logic phase0;

  assign slot_end = slot_end_i;
  assign phase0   = !slot_end_i;

  // Hold each arriving cell until its write slot
  logic [LANES-1:0][WIDTH-1:0] early_q;
  logic [LANES-1:0][WIDTH-1:0] line_q  [WRITE_DELAY];

  always_ff @(posedge clk_i) begin
    if (phase0) begin
      early_q <= in_i;
    end else begin
      line_q[0] <= LATE ? in_i : early_q;
      for (int s = 1; s < WRITE_DELAY; s++) begin
        line_q[s] <= line_q[s-1];
      end
    end
  end

  // Banks
  logic [BANKS-1:0][WIDTH-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    msf_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (wr_en_i[b] || rd_en_i[b]),
        .we_i   (wr_en_i[b]),
        .addr_i (wr_en_i[b] ? wr_row_i[b] : rd_row_i[b]),
        .wdata_i(line_q[WRITE_DELAY-1][wr_lane_i[b]]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Steer each read to its output in phase 0 of slot R + 1
  logic [OUTS-1:0]             out_vld_q;
  logic [OUTS-1:0][BANK_W-1:0] out_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_vld_q  <= '0;
      out_bank_q <= '0;
      raw_vld_o  <= '0;
    end else if (slot_end) begin
      out_vld_q  <= rd_out_vld_i;
      out_bank_q <= rd_out_bank_i;
    end else begin
      raw_vld_o <= out_vld_q;
    end
  end

  always_comb begin
    for (int d = 0; d < OUTS; d++) begin
      raw_o[d] = bank_rdata[out_bank_q[d]];
    end
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_chk
    a_one_access :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_en_i[b] && rd_en_i[b]))
    else $error("msf_om_slice: bank %0d read and written in one cycle", b);

    a_read_phase :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i[b] |-> slot_end)
    else $error("msf_om_slice: bank %0d read outside phase 1", b);
  end
`endif

endmodule
