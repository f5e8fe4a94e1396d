// One single-port RAM wrapper under random traffic
module tb_ssn_ram_1p_case #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned OPS = 1000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i
);
  import tb_ssn_ctl_pkg::check;

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;

  ssn_ram_1p #(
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

  localparam int unsigned WORDS = (WIDTH + 31) / 32;

  function automatic logic [WIDTH-1:0] random_word();
    logic [32*WORDS-1:0] word;
    for (int i = 0; i < WORDS; i++) word[32*i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  initial begin
    en = 0;
    we = 0;
    addr = 0;
    wdata = 0;
    expected_known = 0;
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk_i);
      if (expected_known) begin
        check(rdata === expected, $sformatf(
              "1p %0dx%0d read %h, expected %h", DEPTH, WIDTH, rdata, expected));
      end
      en = ($urandom_range(0, 3) != 0);
      we = (op < DEPTH / 2) ? 1'b1 : ($urandom_range(0, 1) == 0);
      addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
      @(posedge clk_i);
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1;
      end else if (en) begin
        expected = model[addr];
        expected_known = written[addr];
      end
    end
  end
endmodule
