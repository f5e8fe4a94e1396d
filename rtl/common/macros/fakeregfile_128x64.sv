// Simulation model of the fakeregfile_128x64 macro (128 words of 64 bits)
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  ssn_fakeregfile_model #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .rclk_i (rclk),
      .wclk_i (wclk),
      .ren_i  (ren_in),
      .raddr_i(raddr_in),
      .rdata_o(rdata_out),
      .wen_i  (wen_in),
      .waddr_i(waddr_in),
      .wdata_i(wdata_in),
      .wmask_i(wmask_in)
  );

endmodule
