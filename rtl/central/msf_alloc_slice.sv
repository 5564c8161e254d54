// Slot allocator slice of one IM

module msf_alloc_slice
  import msf_pkg::*;
#(
    parameter  cfg_t        CFG       = CFG_64,
    parameter  type         cnt_rpt_t = msf_pkg::cnt_rpt_t,
    parameter  type         grant_t   = msf_pkg::grant_t,
    parameter  int unsigned SLICE     = 0,
    parameter  int unsigned AGE_TICK  = 16,
    localparam int unsigned OCC_W     = $clog2(CFG.vomq_depth + 1),
    localparam int unsigned ROW_W     = (CFG.m > 1) ? $clog2(CFG.m) : 1,
    localparam int unsigned COL_W     = (CFG.k > 1) ? $clog2(CFG.k) : 1
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  ph_i,
    input  logic                                                  age_next_i,
    input  logic     [ROW_W-1:0]                                  shift_i,
    input  logic     [      2:0][      7:0]                       weight_i,
    input  cnt_rpt_t [CFG.n-1:0]                                  cnt_i,
    input  logic     [CFG.m-1:0][CFG.k-1:0][OCC_W-1:0]            col_i,
    output logic     [CFG.m-1:0][CFG.k-1:0][OCC_W-1:0]            col_o,
    output grant_t   [CFG.n-1:0]                                  grant_o,
    input  logic     [ROW_W-1:0]                                  read_row_i,
    input  logic     [COL_W-1:0]                                  read_slice_i,
    output logic     [CFG.m-1:0][CFG.k-1:0][OCC_W-1:0]            rows_o,
    input  logic     [CFG.k-1:0][CFG.m-1:0][CFG.k-1:0][OCC_W-1:0] rows_i,
    output logic     [CFG.m-1:0][CFG.k-1:0][      5:0]            read_o
);

  localparam int unsigned M = CFG.m;
  localparam int unsigned K = CFG.k;

  logic [M-1:0][K-1:0][OCC_W-1:0] occ;
  logic [M-1:0][K-1:0] win;

  // Keep the occupancy column and hand it on
  msf_alloc_occ #(
      .CFG  (CFG),
      .SLICE(SLICE)
  ) u_occ (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ph_i   (ph_i),
      .shift_i(shift_i),
      .win_i  (win),
      .col_i  (col_i),
      .occ_o  (occ),
      .col_o  (col_o),
      .read_row_i(read_row_i),
      .read_slice_i(read_slice_i),
      .rows_o(rows_o),
      .rows_i(rows_i),
      .read_o(read_o)
  );

  // Port decisions, one row each
  for (genvar s = 0; s < CFG.n; s++) begin : g_port
    msf_alloc_port #(
        .CFG      (CFG),
        .cnt_rpt_t(cnt_rpt_t),
        .grant_t  (grant_t),
        .IM       (SLICE),
        .AGE_TICK (AGE_TICK)
    ) u_port (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .ph_i      (ph_i),
        .age_next_i(age_next_i),
        .weight_i  (weight_i),
        .cnt_i     (cnt_i[s]),
        .occ_i     (occ[s]),
        .win_o     (win[s]),
        .grant_o   (grant_o[s])
    );
  end

endmodule
