// Simulation model of the fakeram7_64x25 macro (64 words of 25 bits)
module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);

  ssn_fakeram_model #(
      .WIDTH(25),
      .DEPTH(64)
  ) u_model (
      .clk_i  (clk),
      .ce_i   (ce_in),
      .we_i   (we_in),
      .addr_i (addr_in),
      .wdata_i(wd_in),
      .rdata_o(rd_out)
  );

endmodule
