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

  initial trace = $test$plusargs("load_trace");

  // The decoder takes groups ahead of their loads, and a group taken after a
  // kill may never load, so a start belongs to the oldest waiting take with
  // its first codeword. Older takes that wait are marked as never loaded.
  always @(posedge clk_i) begin
    if (start_i && (current == null || current.done >= 0)) begin
      while (load_waiting < group_loads.size() && group_loads[load_waiting].start != -1)
        load_waiting++;
      for (int i = load_waiting; i < group_loads.size(); i++) begin
        if (group_loads[i].start != -1) continue;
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
      if (kill_i && current.kill_seen < 0) current.kill_seen = cycle;
      if (done_i && cycle > current.start) begin
        current.done = cycle;
        if (trace)
          $display("load: seq %0d group %0d taken at cycle %0d, loaded from %0d to %0d, kill at %0d, drop %0d",
                   current.seq, current.group, current.taken, current.start, current.done,
                   current.kill_seen, current.drop_at_start);
      end
    end
    cycle++;
  end

endmodule
