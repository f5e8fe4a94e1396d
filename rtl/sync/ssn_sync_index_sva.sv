// Antenna index of a per-antenna pick stays below NANT whenever it is used
module ssn_sync_index_sva
  import ssn_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             use_i,
    input logic [ANT_W-1:0] index_i
);

  a_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) use_i |-> 32'(index_i) < NANT)
  else $error("antenna index %0d used with %0d antennas", index_i, NANT);

endmodule
