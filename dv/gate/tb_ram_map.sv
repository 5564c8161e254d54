// Check of the RAM wrappers as layout builds them

module tb_ram_map;

  localparam int Shapes = 9;

  logic              clk = 1'b0;
  logic [Shapes-1:0] done;
  int                errors     [Shapes];

  always #1 clk = ~clk;

  // Cover every macro, several rows and several columns
  ram_sp_check #(
      .WIDTH(643),
      .DEPTH(1024)
  ) u_sp_rows (
      .clk_i(clk),
      .done_o(done[0]),
      .errors_o(errors[0])
  );
  ram_sp_check #(
      .WIDTH(643),
      .DEPTH(64)
  ) u_sp_d64 (
      .clk_i(clk),
      .done_o(done[1]),
      .errors_o(errors[1])
  );
  ram_sp_check #(
      .WIDTH(40),
      .DEPTH(100)
  ) u_sp_small (
      .clk_i(clk),
      .done_o(done[2]),
      .errors_o(errors[2])
  );
  ram_sp_check #(
      .WIDTH(8),
      .DEPTH(16)
  ) u_sp_flops (
      .clk_i(clk),
      .done_o(done[3]),
      .errors_o(errors[3])
  );
  ram_1r1w_check #(
      .WIDTH(15),
      .DEPTH(1024)
  ) u_rf_rows (
      .clk_i(clk),
      .done_o(done[4]),
      .errors_o(errors[4])
  );
  ram_1r1w_check #(
      .WIDTH(60),
      .DEPTH(320)
  ) u_rf_odd (
      .clk_i(clk),
      .done_o(done[5]),
      .errors_o(errors[5])
  );
  ram_1r1w_check #(
      .WIDTH(288),
      .DEPTH(16)
  ) u_rf_d32 (
      .clk_i(clk),
      .done_o(done[6]),
      .errors_o(errors[6])
  );
  ram_1r1w_check #(
      .WIDTH(1024),
      .DEPTH(64)
  ) u_rf_d64 (
      .clk_i(clk),
      .done_o(done[7]),
      .errors_o(errors[7])
  );
  ram_1r1w_check #(
      .WIDTH(27),
      .DEPTH(16)
  ) u_rf_flops (
      .clk_i(clk),
      .done_o(done[8]),
      .errors_o(errors[8])
  );

  initial begin
    int total;
    $display("tb_ram_map: running %0d shapes", Shapes);
    wait (&done);
    total = 0;
    for (int s = 0; s < Shapes; s++) total += errors[s];
    $display("tb_ram_map: %0d mismatches", total);
    if (total == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
