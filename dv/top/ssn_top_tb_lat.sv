// Latency monitor bound into ssn_top: LLRs of symbol n against the last
// sample of symbol n+3, and the last sample against the burst's trailer
module ssn_top_tb_lat
  import ssn_pkg::*;
  import ssn_top_tb_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic             clk_i,
    input logic [NANT-1:0]  s_axis_ant_tvalid_i,
    input logic             demap_deint_valid,
    input logic             demap_deint_ready,
    input ssn_llr_t         demap_deint_beat,
    input logic             out_ctl_valid,
    input ssn_burst_t       out_ctl_burst,
    input logic             irq_o
);

  longint cycle = 0;
  bit llr_trace;
  longint sample_cycle[$];
  logic irq_q = 1'b0;
  burst_timing awaiting_record[$];

  initial llr_trace = $test$plusargs("llr_trace");

  // The drivers present a sample set on every port at once, in reset too,
  // so the count of beats on port 0 is the index into the model's files.
  always @(posedge clk_i) begin
    cycle++;
    if (s_axis_ant_tvalid_i[0]) sample_cycle.push_back(cycle);

    if (demap_deint_valid && demap_deint_ready && demap_deint_beat.kind == BEAT_DATA &&
        demap_deint_beat.last)
      llr_symbol(int'(demap_deint_beat.burst.seq), int'(demap_deint_beat.sym));

    if (out_ctl_valid) trailer(int'(out_ctl_burst.seq));

    // With only IRQ_ENABLE.CPL set and IRQ_STATUS.CPL cleared before every
    // drain, a rising irq_o marks the cycle after a record was written. It
    // belongs to the newest trailer; older ones wrote while irq_o was high.
    if (irq_o && !irq_q && awaiting_record.size() > 0) record_written();
    irq_q = irq_o;
  end

  function automatic longint cycle_of(longint index);
    return index < sample_cycle.size() ? sample_cycle[index] : cycle + 1;
  endfunction

  function automatic void llr_symbol(int seq, int sym);
    burst_timing t;
    longint index;
    longint latency;
    if (!timing_by_seq.exists(seq)) return;
    t = timing_by_seq[seq];
    if (sym + 3 >= t.nsym) return;

    // Last sample of data symbol sym+3; the preamble is symbol -1
    index = t.preamble + longint'(sym + 3 + 2) * t.sym_len - 1;
    // A sample not driven yet means the LLRs came first: count that as -1
    latency = cycle - cycle_of(index);
    t.llr_seen++;
    if (llr_trace)
      $display("latency: burst seq %0d data symbol %0d: LLRs %0d cycles after the last sample of symbol %0d",
               seq, sym, latency, sym + 3);
    if (latency > t.llr_worst) t.llr_worst = int'(latency);
    if (!t.llr_bounded) return;
    if (latency > llr_worst_all) llr_worst_all = int'(latency);
    check(latency <= longint'(LLR_BOUND), $sformatf(
          "burst seq %0d data symbol %0d: LLRs %0d cycles after the last sample of symbol %0d",
          seq, sym, latency, sym + 3));
  endfunction

  function automatic void record_written();
    burst_timing t = awaiting_record[$];
    t.record_seen = 1'b1;
    t.record_latency = cycle - cycle_of(t.last_sample);
    awaiting_record.delete();
  endfunction

  function automatic void trailer(int seq);
    burst_timing t;
    if (!timing_by_seq.exists(seq)) return;
    t = timing_by_seq[seq];
    if (t.cpl_seen || t.last_sample < 0) return;
    t.cpl_seen = 1'b1;
    t.cpl_latency = cycle - cycle_of(t.last_sample);
    awaiting_record.push_back(t);
    if (t.cpl_latency > cpl_worst_all) cpl_worst_all = t.cpl_latency;
    if (t.cpl_bounded) begin
      if (t.cpl_latency > cpl_worst_bounded) cpl_worst_bounded = t.cpl_latency;
      check(t.cpl_latency <= longint'(CPL_BOUND), $sformatf(
            "burst seq %0d: trailer %0d cycles after the last sample", seq, t.cpl_latency));
    end
  endfunction

endmodule
