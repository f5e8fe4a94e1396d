// Checker of ssn_queue: flags from flops, occupancy and the head register
/* verilator lint_off UNUSEDSIGNAL */
module ssn_queue_chk #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = 3
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               in_valid_i,
    input logic               in_ready_o,
    input logic               out_valid_o,
    input logic               out_ready_i,
    input logic [COUNT_W-1:0] count_o,
    input logic               head_valid_q,
    input logic               ready_q
);

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // Outputs
  flags_from_flops :
  assert property (@(posedge clk_i) in_ready_o == ready_q && out_valid_o == head_valid_q)
  else $error("queue flags differ from their flops");

  reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !in_ready_o && !out_valid_o)
  else $error("queue ready %0b or valid %0b in reset", in_ready_o, out_valid_o);

  // Occupancy
  count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) <= DEPTH)
  else $error("queue count %0d above depth %0d", count_o, DEPTH);

  // Ready rises one cycle after reset
  ready_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $past(rst_ni) |-> in_ready_o == (32'(count_o) != DEPTH))
  else $error("queue ready %0b with %0d of %0d beats", in_ready_o, count_o, DEPTH);

  valid_when_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (count_o != '0))
  else $error("queue valid %0b with %0d beats", out_valid_o, count_o);

  count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $past(rst_ni) |->
                       count_o == $past(count_o) + COUNT_W'($past(push)) - COUNT_W'($past(pop)))
  else $error("queue count %0d after %0d with push %0b, pop %0b", count_o, $past(count_o),
              $past(push), $past(pop));

  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) == DEPTH |-> !push)
  else $error("queue took a beat with all %0d entries held", DEPTH);

endmodule
