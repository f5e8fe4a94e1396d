// One two-port RAM wrapper under random traffic
module tb_ssn_ram_1r1w_case #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned OPS = 1000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i
);
  import tb_ssn_ctl_pkg::check;

  logic re;
  logic we;
  logic [ADDR_W-1:0] raddr;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;

  ssn_ram_1r1w #(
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

  localparam int unsigned WORDS = (WIDTH + 31) / 32;

  function automatic logic [WIDTH-1:0] random_word();
    logic [32*WORDS-1:0] word;
    for (int i = 0; i < WORDS; i++) word[32*i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  initial begin
    re = 0;
    we = 0;
    raddr = 0;
    waddr = 0;
    wdata = 0;
    expected_known = 0;
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk_i);
      if (expected_known) begin
        check(rdata === expected, $sformatf(
              "1r1w %0dx%0d read %h, expected %h", DEPTH, WIDTH, rdata, expected));
      end
      re = (op >= DEPTH) && ($urandom_range(0, 3) != 0);
      we = (op < DEPTH) || ($urandom_range(0, 1) == 0);
      waddr = (op < DEPTH) ? ADDR_W'(op) : ADDR_W'($urandom_range(0, DEPTH - 1));
      raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      if (re && we && raddr == waddr) raddr = (raddr == ADDR_W'(DEPTH - 1)) ? '0 : raddr + 1'b1;
      wdata = random_word();
      @(posedge clk_i);
      if (re) begin
        expected = model[raddr];
        expected_known = written[raddr];
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1;
      end
    end
  end
endmodule
