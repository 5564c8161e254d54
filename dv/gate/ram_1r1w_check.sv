// Random check of one two-port RAM shape

module ram_1r1w_check #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned OPS = 4000,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  logic              re;
  logic              we;
  logic [ADDR_W-1:0] raddr;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model    [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              check_q;
  int                count;

  // Fill a word of any width with random bits
  function automatic logic [WIDTH-1:0] random_word();
    logic [((WIDTH+31)/32)*32-1:0] wide;
    for (int b = 0; b < WIDTH; b += 32) wide[b+:32] = $urandom;
    return wide[WIDTH-1:0];
  endfunction

  msf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  initial begin
    count = 0;
    errors_o = 0;
    done_o = 1'b0;
    check_q = 1'b0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
  end

  // Write every word first, then read and write at random, often together
  always @(posedge clk_i) begin
    if (check_q && rdata !== expected) begin
      errors_o <= errors_o + 1;
      if (errors_o < 4) $display("ram_1r1w_check %0dx%0d: read data mismatch", DEPTH, WIDTH);
    end
    if (re) begin
      expected <= model[raddr];
    end
    if (we) begin
      model[waddr] <= wdata;
    end

    check_q <= count > DEPTH + 1;
    count   <= count + 1;
    if (count < DEPTH) begin
      re <= 1'b0;
      we <= 1'b1;
      waddr <= ADDR_W'(count);
    end else begin
      re <= ($urandom % 4) != 0;
      we <= ($urandom % 2) == 0;
      raddr <= ADDR_W'($urandom % DEPTH);
      waddr <= ($urandom % 4) == 0 ? raddr : ADDR_W'($urandom % DEPTH);
    end
    wdata  <= random_word();
    done_o <= count >= OPS;
  end

endmodule
