// Load window of each group at the soft buffer's ports, bound into ssn_ldpc_soft
module ssn_top_tb_load
  import ssn_pkg::*;
  import ssn_top_tb_pkg::*;
(
    input logic             clk_i,
    input logic             start_i,
    input logic [NCW_W-1:0] cw_base_i,
    input logic             done_i,
    input logic             kill_i,
    input logic             drop_i
);

  longint cycle = 0;
  group_load current;
  bit trace;
  int starts_in_load = 0;

  initial trace = $test$plusargs("load_trace");

  // The decoder takes groups ahead of their loads, and a group taken after a
  // kill may never load, so a start belongs to the oldest waiting take with
  // its first codeword. Older takes that wait are marked as never loaded.
  always @(posedge clk_i) begin
    if (start_i && (current == null || current.done >= 0)) begin
      foreach (group_loads[i])
        if (group_loads[i].start == -1) begin
          if (group_loads[i].cw_base == int'(cw_base_i)) begin
            current = group_loads[i];
            break;
          end
          group_loads[i].start = -2;
        end
      if (current != null && current.start == -1) begin
        current.start = cycle;
        current.drop_at_start = drop_i;
        if (drop_rise.exists(current.seq)) current.drop_since = drop_rise[current.seq];
        load_starts++;
      end
    end
    if (current != null && current.start >= 0 && current.done < 0) begin
      if (start_i) starts_in_load++;
      if (kill_i && current.kill_seen < 0) current.kill_seen = cycle;
      if (done_i && cycle > current.start) begin
        current.done = cycle;
        if (trace)
          $display("load: seq %0d group %0d taken at cycle %0d, loaded from %0d to %0d, kill seen at %0d, drop %0d, start %0d",
                   current.seq, current.group, current.taken, current.start, current.done,
                   current.kill_seen, current.drop_at_start, starts_in_load);
        starts_in_load = 0;
      end
    end
    cycle++;
  end

endmodule
