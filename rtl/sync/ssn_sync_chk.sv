// Assertions on the ssn_sync links and its decision invariants
module ssn_sync_chk
  import ssn_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       ctl_sync_valid_i,
    input logic       ctl_sync_ready_o,
    input ssn_burst_t ctl_sync_burst_i,
    input logic       sync_ctl_bind_valid_o,
    input logic       ctl_sync_bind_ok_i,
    input logic       sync_ctl_sched_valid_o,
    input logic       sync_ingress_valid_o,
    input logic       sync_ingress_ready_i,
    input ssn_burst_t sync_ingress_burst_o,
    input logic       emit,
    input logic       out_in_ready,
    input logic       detect_arm,
    input logic       fine_start,
    input logic       floor_valid_q
);

  // Handshakes
  // The controller may mark an offered descriptor aborted, so that one flag
  // may rise while it waits; every other field holds
  ssn_burst_t ctl_burst_fixed;
  always_comb begin
    ctl_burst_fixed = ctl_sync_burst_i;
    ctl_burst_fixed.flags.aborted = 1'b0;
  end

  a_ctl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_sync_valid_i && !ctl_sync_ready_o |=> ctl_sync_valid_i && $stable(
      ctl_burst_fixed
  ) && ($past(
      ctl_sync_burst_i.flags.aborted
  ) -> ctl_sync_burst_i.flags.aborted));
  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_ingress_valid_o && !sync_ingress_ready_i |=>
      sync_ingress_valid_o && $stable(
      sync_ingress_burst_o
  ));
  a_reset_quiet :
  assert property (@(posedge clk_i)
      !rst_ni |-> !ctl_sync_ready_o && !sync_ingress_valid_o && !sync_ctl_bind_valid_o);

  // One decision, one schedule pulse, never into a full queue
  a_emit_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |-> out_in_ready);
  a_sched_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |=> sync_ctl_sched_valid_o);
  a_sched_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_ctl_sched_valid_o |=> !sync_ctl_sched_valid_o);
  a_bind_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_ctl_bind_valid_o |=> !sync_ctl_bind_valid_o);
  a_arm_after_bind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) detect_arm |-> $past(
      sync_ctl_bind_valid_o, BIND_LAT + 1
  ));

  // The controller's answer comes BIND_LAT cycles after the request, and only then
  a_bind_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_sync_bind_ok_i |-> $past(
      sync_ctl_bind_valid_o, BIND_LAT
  ));
  a_fine_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fine_start |=> !fine_start);

  // The noise floor must reach the fine timing before it ranks, which is at
  // least N/2 = 256 buffer reads after its start
  a_floor_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fine_start |-> ##[1:64] floor_valid_q);

  // Bursts without data never carry a start for the feeders to read
  a_no_start_without_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_ingress_valid_o && (sync_ingress_burst_o.flags.missed || sync_ingress_burst_o.flags.late ||
      sync_ingress_burst_o.flags.coef_missing || sync_ingress_burst_o.flags.aborted) |->
      sync_ingress_burst_o.start == '0);

endmodule
