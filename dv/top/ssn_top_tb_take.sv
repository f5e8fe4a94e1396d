// Group takes at the decoder's input port, bound into ssn_ldpc
module ssn_top_tb_take
  import ssn_pkg::*;
  import ssn_top_tb_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   deint_ldpc_valid_i,
    input logic                   deint_ldpc_ready_o,
    input ssn_group_t             deint_ldpc_beat_i,
    input logic       [SEQ_N-1:0] ctl_kill_i,
    input logic       [SEQ_N-1:0] ctl_drop_i
);

  longint cycle = 0;
  logic [SEQ_N-1:0] kill_q = '0;
  logic [SEQ_N-1:0] drop_q = '0;

  always @(posedge clk_i) begin
    if (ctl_kill_i != kill_q || ctl_drop_i != drop_q)
      for (int s = 0; s < SEQ_N; s++) begin
        if (ctl_kill_i[s] && !kill_q[s]) kill_rise[s] = cycle;
        if (ctl_drop_i[s] && !drop_q[s]) drop_rise[s] = cycle;
        if (!ctl_drop_i[s] && drop_q[s]) drop_rise.delete(s);
      end
    kill_q = ctl_kill_i;
    drop_q = ctl_drop_i;

    // A reset drops every group still waiting for its load
    if (!rst_ni)
      for (int i = load_waiting; i < group_loads.size(); i++)
        if (group_loads[i].start == -1) group_loads[i].start = -2;

    if (deint_ldpc_valid_i && deint_ldpc_ready_o && deint_ldpc_beat_i.kind == BEAT_DATA) begin
      group_load load;
      int per;
      load = new();
      per = int'(LANES) / (48 << deint_ldpc_beat_i.burst.desc.z);
      load.seq = int'(deint_ldpc_beat_i.burst.seq);
      // The partial group comes first, so a group's index rounds its first codeword up
      load.group = (int'(deint_ldpc_beat_i.cw_base) + per - 1) / per;
      load.cw_base = int'(deint_ldpc_beat_i.cw_base);
      load.taken = cycle;
      group_loads.push_back(load);
    end
    cycle++;
  end

endmodule
