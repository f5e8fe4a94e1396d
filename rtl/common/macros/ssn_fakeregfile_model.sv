// Behaviour of the platform's fakeregfile macros: one read and one write port
// on one clock, read data registered and held, per-bit write mask
module ssn_fakeregfile_model #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk_i,
    input  logic              wclk_i,
    input  logic              ren_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              wen_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic [ WIDTH-1:0] wmask_i
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge wclk_i) begin
    if (wen_i) begin
      mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  always_ff @(posedge rclk_i) begin
    if (ren_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

endmodule
