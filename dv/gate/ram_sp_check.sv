// Random check of one single-port RAM shape

module ram_sp_check #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned OPS = 4000,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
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

  msf_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  initial begin
    count = 0;
    errors_o = 0;
    done_o = 1'b0;
    check_q = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
  end

  // Write every word first, then mix reads, writes and idle cycles
  always @(posedge clk_i) begin
    if (check_q && rdata !== expected) begin
      errors_o <= errors_o + 1;
      if (errors_o < 4) $display("ram_sp_check %0dx%0d: read data mismatch", DEPTH, WIDTH);
    end
    if (en && !we) begin
      expected <= model[addr];
    end
    if (en && we) begin
      model[addr] <= wdata;
    end

    // Check the held read data through writes and idle cycles too
    check_q <= count > DEPTH + 1;
    count   <= count + 1;
    if (count < DEPTH) begin
      en   <= 1'b1;
      we   <= 1'b1;
      addr <= ADDR_W'(count);
    end else begin
      en   <= ($urandom % 4) != 0;
      we   <= ($urandom % 3) == 0;
      addr <= ADDR_W'($urandom % DEPTH);
    end
    wdata  <= random_word();
    done_o <= count >= OPS;
  end

endmodule
