// Abort that meets its trailer, for ssn_ctl_chk
/* verilator lint_off UNUSEDSIGNAL */
module ssn_ctl_kill_sva
  import ssn_pkg::*;
  import ssn_ctl_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   abort_i,
    input logic       [SEQ_W-1:0] abort_seq_i,
    input abort_e                 abort_result_i,
    input logic                   out_ctl_valid_i,
    input ssn_burst_t             out_ctl_burst_i,
    input logic       [SEQ_N-1:0] ctl_kill_o
);

  logic meet;
  assign meet = abort_i && out_ctl_valid_i && out_ctl_burst_i.seq == abort_seq_i;

  logic meet_q;
  logic [SEQ_W-1:0] meet_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meet_q     <= 1'b0;
      meet_seq_q <= '0;
    end else begin
      meet_q     <= meet;
      meet_seq_q <= abort_seq_i;
    end
  end

  abort_meets_trailer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meet |-> abort_result_i == ABORT_DONE)
  else $error("abort of %0d in its trailer's cycle not reported done", abort_seq_i);

  abort_meets_trailer_no_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meet_q |-> !ctl_kill_o[meet_seq_q])
  else $error("abort of %0d in its trailer's cycle set a kill", abort_seq_i);

endmodule

