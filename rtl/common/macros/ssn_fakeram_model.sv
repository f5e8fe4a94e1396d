// Behaviour of the platform's single-port fakeram macros: one access per
// cycle, read data registered and held until the next read, no write mask
module ssn_fakeram_model #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (ce_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
    if (ce_i && !we_i) begin
      rdata_o <= mem_q[addr_i];
    end
  end

endmodule
