// Simulation model of the fakeregfile_32x46 macro (32 words of 46 bits)
module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  ssn_fakeregfile_model #(
      .WIDTH(46),
      .DEPTH(32)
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
