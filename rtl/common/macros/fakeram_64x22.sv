// Simulation model of the fakeram_64x22 macro (64 words of 22 bits)
module fakeram_64x22 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [21:0] wd_in,
    output logic [21:0] rd_out
);

  ssn_fakeram_model #(
      .WIDTH(22),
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
