// Random driver for a proof wrapper

module fv_sim;

  localparam int unsigned FREE_W = `FV_FREE_W;
  localparam int unsigned WORDS = (FREE_W + 31) / 32;

  logic                       clk = 1'b0;
  logic        [  FREE_W-1:0] free;
  logic        [WORDS*32-1:0] draw;
  logic        [WORDS*32-1:0] keep;
  int unsigned                cycles;
  int unsigned                hold;

  `FV_TOP u_top (
      .clk_i (clk),
      .free_i(free)
  );

  // Run the clock and draw the free inputs away from the edge
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("hold=%d", hold)) hold = 0;
    $display("fv_sim: %0d cycles, inputs held with odds 1 - 2^-%0d", cycles, hold);
    free = '0;
    for (int unsigned c = 0; c < cycles; c++) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      // Keep each input with odds 1 - 2^-hold, so that levels last for a while
      for (int w = 0; w < WORDS; w++) begin
        draw[w*32+:32] = $urandom;
        keep[w*32+:32] = '1;
        for (int h = 0; h < hold; h++) keep[w*32+:32] &= $urandom;
        if (hold == 0) keep[w*32+:32] = '0;
      end
      free = (free & keep[FREE_W-1:0]) | (draw[FREE_W-1:0] & ~keep[FREE_W-1:0]);
      if (c % 20000 == 0) $display("fv_sim: cycle %0d", c);
    end
    $display("PASS");
    $finish;
  end

endmodule
