// Event probe bound into ssn_ctl: window openings, bank releases, takes, kills,
// trailers, skew events, overruns and the last samples that sync schedules
module ssn_top_ctl_chain
  import ssn_pkg::*;
  import ssn_top_ctl_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              sync_ctl_bind_valid_i,
    input logic [SET_W-1:0]  sync_ctl_bind_set_i,
    input logic              ctl_sync_bind_ok_o,
    input logic              ctl_sync_bind_bank_o,
    input logic              ctl_sync_valid_o,
    input logic              ctl_sync_ready_i,
    input ssn_burst_t        ctl_sync_burst_o,
    input logic              out_ctl_valid_i,
    input ssn_burst_t        out_ctl_burst_i,
    input logic [SEQ_N-1:0]  ctl_kill_o,
    input logic              ingress_ctl_overrun_i,
    input logic              ingress_ctl_skew_i,
    input logic              chest_ctl_release_valid_i,
    input logic              chest_ctl_release_bank_i,
    input logic              sync_ctl_sched_valid_i,
    input logic [SEQ_W-1:0]  sync_ctl_sched_seq_i,
    input logic [TIME_W-1:0] sync_ctl_sched_last_i
);

  longint cycle = 0;
  logic [SEQ_N-1:0] kill_q = '0;
  // The controller answers a bind request BIND_LAT cycles after it
  logic [BIND_LAT-1:0] answer_due_q = '0;

  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni) begin
      if (sync_ctl_bind_valid_i) begin
        bind_cycle.push_back(cycle);
        bind_set.push_back(int'(sync_ctl_bind_set_i));
      end
      if (answer_due_q[BIND_LAT-1]) begin
        bind_ok.push_back(ctl_sync_bind_ok_o);
        bind_bank.push_back(int'(ctl_sync_bind_bank_o));
      end
      if (ctl_sync_valid_o && ctl_sync_ready_i) take_cycle[int'(ctl_sync_burst_o.seq)] = cycle;
      if (out_ctl_valid_i) trailer_cycle[int'(out_ctl_burst_i.seq)] = cycle;
      for (int s = 0; s < SEQ_N; s++)
        if (ctl_kill_o[s] && !kill_q[s]) kill_cycle[s] = cycle;
      if (ingress_ctl_overrun_i) overrun_pulses++;
      if (ingress_ctl_skew_i) skew_cycle.push_back(cycle);
      if (sync_ctl_sched_valid_i)
        sched_last[int'(sync_ctl_sched_seq_i)] = longint'(sync_ctl_sched_last_i);
      if (chest_ctl_release_valid_i) begin
        release_cycle.push_back(cycle);
        release_bank.push_back(int'(chest_ctl_release_bank_i));
      end
    end
    kill_q = rst_ni ? ctl_kill_o : '0;
    answer_due_q = rst_ni ? {answer_due_q[BIND_LAT-2:0], sync_ctl_bind_valid_i} : '0;
  end

endmodule
