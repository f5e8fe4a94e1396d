// Simulation model of the fakeram_512x8 macro (512 words of 8 bits)
module fakeram_512x8 (
    input  logic       clk,
    input  logic       ce_in,
    input  logic       we_in,
    input  logic [8:0] addr_in,
    input  logic [7:0] wd_in,
    output logic [7:0] rd_out
);

  ssn_fakeram_model #(
      .WIDTH(8),
      .DEPTH(512)
  ) u_model (
      .clk_i  (clk),
      .ce_i   (ce_in),
      .we_i   (we_in),
      .addr_i (addr_in),
      .wdata_i(wd_in),
      .rdata_o(rd_out)
  );

endmodule
