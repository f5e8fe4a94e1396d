// Queue payload order and abort results, for ssn_ctl_chk
/* verilator lint_off UNUSEDSIGNAL */
module ssn_ctl_queues_sva
  import ssn_pkg::*;
  import ssn_ctl_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   post_accept_i,
    input ssn_desc_t              post_desc_i,
    input logic       [SEQ_W-1:0] next_seq_i,
    input logic       [SEQ_W-1:0] head_seq_i,
    input logic       [SEQ_W-1:0] done_seq_i,
    input logic       [SEQ_W-1:0] pop_seq_i,
    input logic                   ctl_sync_valid_o,
    input ssn_burst_t             ctl_sync_burst_o,
    input logic                   out_ctl_valid_i,
    input ssn_cpl_t               cpl_record_i,
    input logic                   cpl_valid_i,
    input ssn_cpl_t               cpl_head_i,
    input logic                   abort_i,
    input logic       [SEQ_W-1:0] abort_seq_i,
    input abort_e                 abort_result_i
);

  // Posted descriptors and written records by sequence number
  ssn_desc_t desc_by_seq[SEQ_N];
  ssn_cpl_t  cpl_by_seq [SEQ_N];

  always_ff @(posedge clk_i) begin
    if (post_accept_i) desc_by_seq[next_seq_i] <= post_desc_i;
    if (out_ctl_valid_i) cpl_by_seq[done_seq_i] <= cpl_record_i;
  end

  desc_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctl_sync_valid_o |-> ctl_sync_burst_o.desc == desc_by_seq[head_seq_i])
  else $error("descriptor %0d offered out of post order", head_seq_i);

  cpl_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cpl_valid_i |-> cpl_head_i == cpl_by_seq[pop_seq_i])
  else $error("completion head is not the record of %0d", pop_seq_i);

  cpl_valid_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_i == (done_seq_i != pop_seq_i))
  else $error("completion head valid disagrees with the waiting count");

  // Abort result from the counters, the trailer of the same cycle winning
  logic [SEQ_W-1:0] offset;
  abort_e expected;

  assign offset = abort_seq_i - pop_seq_i;

  always_comb begin
    if ((out_ctl_valid_i && done_seq_i == abort_seq_i) ||
        offset < SEQ_W'(done_seq_i - pop_seq_i)) begin
      expected = ABORT_DONE;
    end else if (offset < SEQ_W'(head_seq_i - pop_seq_i)) begin
      expected = ABORT_CHAIN;
    end else if (offset < SEQ_W'(next_seq_i - pop_seq_i)) begin
      expected = ABORT_QUEUED;
    end else begin
      expected = ABORT_UNKNOWN;
    end
  end

  abort_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> abort_result_i == expected)
  else $error("abort of %0d answered %0d, expected %0d", abort_seq_i, abort_result_i, expected);

endmodule

