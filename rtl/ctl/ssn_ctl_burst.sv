// Descriptor and completion queues. Four sequence counters (next post, queue
// head, next trailer, completion head) give every count by subtraction, and
// the credit rule compares outstanding descriptors with DESC_DEPTH when a post
// reaches the end of its check. Aborts of queued descriptors are kept as marks
// by position behind the head and ride out with the descriptor.
module ssn_ctl_burst
  import ssn_pkg::*;
  import ssn_ctl_pkg::*;
#(
    parameter int unsigned NANT         = 2,
    parameter int unsigned LANES        = 384,
    parameter int unsigned DESC_DEPTH   = 16,
    parameter int unsigned SOFT_ENTRIES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Post
    input  logic      regs_burst_post_i,
    input  ssn_desc_t regs_burst_desc_i,
    output logic      burst_regs_post_done_o,
    output logic      burst_regs_post_field_o,
    output logic      burst_regs_post_full_o,
    output logic      burst_regs_post_credit_o,

    // Pop
    input  logic     regs_burst_pop_i,
    output logic     burst_regs_pop_empty_o,
    output logic     burst_regs_cpl_valid_o,
    output ssn_cpl_t burst_regs_cpl_o,

    // Abort
    input  logic               regs_burst_abort_i,
    input  logic   [SEQ_W-1:0] regs_burst_abort_seq_i,
    output abort_e             burst_regs_abort_result_o,
    output logic               burst_track_abort_o,

    // Counts
    output logic [COUNT_W-1:0] burst_regs_queued_o,
    output logic [COUNT_W-1:0] burst_regs_outstanding_o,
    output logic [COUNT_W-1:0] burst_regs_waiting_o,
    output logic [  SEQ_W-1:0] burst_regs_last_seq_o,
    output logic [  SEQ_W-1:0] burst_track_head_seq_o,
    output logic [  SEQ_W-1:0] burst_track_done_seq_o,

    // Completion written
    output logic       burst_regs_cpl_write_o,
    output ssn_flags_t burst_regs_cpl_flags_o,

    // Chain
    output logic       ctl_sync_valid_o,
    input  logic       ctl_sync_ready_i,
    output ssn_burst_t ctl_sync_burst_o,

    input logic       out_ctl_valid_i,
    input ssn_burst_t out_ctl_burst_i,

    input logic [TIME_W-1:0] track_burst_t_done_i,
    input logic              track_burst_aborted_i,
    input logic              track_burst_timeout_i
);

  localparam int unsigned MARK_W = DESC_DEPTH;

  logic [SEQ_W-1:0] next_seq_q;
  logic [SEQ_W-1:0] head_seq_q;
  logic [SEQ_W-1:0] done_seq_q;
  logic [SEQ_W-1:0] pop_seq_q;
  logic [SEQ_W-1:0] last_seq_q;
  logic [SEQ_W-1:0] queued;
  logic [SEQ_W-1:0] outstanding;
  logic [SEQ_W-1:0] waiting;
  logic [SEQ_W-1:0] chain_end;

  assign queued      = next_seq_q - head_seq_q;
  assign outstanding = next_seq_q - pop_seq_q;
  assign waiting     = done_seq_q - pop_seq_q;
  assign chain_end   = head_seq_q - pop_seq_q;

  // Static checks
  logic check_done;
  logic check_ok;

  ssn_ctl_check #(
      .NANT        (NANT),
      .LANES       (LANES),
      .SOFT_ENTRIES(SOFT_ENTRIES)
  ) u_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(regs_burst_post_i),
      .desc_i (regs_burst_desc_i),
      .done_o (check_done),
      .ok_o   (check_ok)
  );

  // Post verdict, with the counts before a take or pop in the same cycle
  logic full;
  logic credit;
  logic accept;

  assign full = queued >= SEQ_W'(DESC_DEPTH);
  assign credit = outstanding >= SEQ_W'(DESC_DEPTH);
  assign accept = check_done && check_ok && !full && !credit;

  assign burst_regs_post_done_o = check_done;
  assign burst_regs_post_field_o = !check_ok;
  assign burst_regs_post_full_o = full;
  assign burst_regs_post_credit_o = credit;

  // Descriptor queue
  logic desc_valid;
  ssn_desc_t desc_head;
  logic take;
  wire [$clog2(DESC_DEPTH+1)-1:0] unused_desc_count;

  ssn_ctl_queue #(
      .WIDTH($bits(ssn_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (accept),
      .push_data_i (regs_burst_desc_i),
      .pop_i       (take),
      .head_valid_o(desc_valid),
      .head_data_o (desc_head),
      .count_o     (unused_desc_count)
  );

  assign take = desc_valid && ctl_sync_ready_i;

  // Abort: the trailer of that burst in the same cycle wins
  logic [SEQ_W-1:0] abort_offset;
  logic [SEQ_W-1:0] abort_position;
  abort_e abort_result;
  logic abort_trailer;
  logic [MARK_W-1:0] mark_q;
  logic [MARK_W-1:0] mark_set;
  logic [MARK_W-1:0] mark_now;

  assign abort_offset   = regs_burst_abort_seq_i - pop_seq_q;
  assign abort_position = regs_burst_abort_seq_i - head_seq_q;
  assign abort_trailer  = out_ctl_valid_i && (out_ctl_burst_i.seq == regs_burst_abort_seq_i);

  always_comb begin
    if (abort_trailer || abort_offset < waiting) begin
      abort_result = ABORT_DONE;
    end else if (abort_offset < chain_end) begin
      abort_result = ABORT_CHAIN;
    end else if (abort_offset < outstanding) begin
      abort_result = ABORT_QUEUED;
    end else begin
      abort_result = ABORT_UNKNOWN;
    end
  end

  assign burst_regs_abort_result_o = abort_result;
  assign burst_track_abort_o = regs_burst_abort_i && (abort_result == ABORT_CHAIN);

  always_comb begin
    mark_set = '0;
    for (int unsigned i = 0; i < MARK_W; i++) begin
      mark_set[i] = regs_burst_abort_i && (abort_result == ABORT_QUEUED) &&
          (abort_position == SEQ_W'(i));
    end
  end

  assign mark_now = mark_q | mark_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else if (take) begin
      mark_q <= mark_now >> 1;
    end else begin
      mark_q <= mark_now;
    end
  end

  always_comb begin
    ctl_sync_burst_o               = '0;
    ctl_sync_burst_o.seq           = head_seq_q;
    ctl_sync_burst_o.desc          = desc_head;
    ctl_sync_burst_o.flags.aborted = mark_now[0];
  end
  assign ctl_sync_valid_o = desc_valid;

  // Completion record; the trailer's copy of the descriptor and sync's
  // working values are not reported
  wire ssn_burst_t unused_trailer;
  assign unused_trailer = out_ctl_burst_i;

  ssn_cpl_t record;
  ssn_flags_t record_flags;
  logic cpl_valid;
  logic pop;
  wire [$clog2(DESC_DEPTH+1)-1:0] unused_cpl_count;

  always_comb begin
    record_flags         = out_ctl_burst_i.flags;
    record_flags.aborted = out_ctl_burst_i.flags.aborted || track_burst_aborted_i;
    record_flags.timeout = out_ctl_burst_i.flags.timeout || track_burst_timeout_i;
  end

  always_comb begin
    record.seq       = out_ctl_burst_i.seq;
    record.flags     = record_flags;
    record.slot      = out_ctl_burst_i.desc.slot;
    record.iters_max = out_ctl_burst_i.iters_max;
    record.crc_pass  = out_ctl_burst_i.crc_pass;
    record.cw_done   = out_ctl_burst_i.cw_done;
    record.snr_db    = out_ctl_burst_i.snr_db;
    record.cfo       = out_ctl_burst_i.cfo;
    record.t_done    = track_burst_t_done_i;
    record.noise     = out_ctl_burst_i.noise;
    record.sat_count = out_ctl_burst_i.sat_count;
  end

  assign pop = regs_burst_pop_i && (waiting != '0);
  assign burst_regs_pop_empty_o = (waiting == '0);

  ssn_ctl_queue #(
      .WIDTH($bits(ssn_cpl_t)),
      .DEPTH(DESC_DEPTH)
  ) u_cpl_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (out_ctl_valid_i),
      .push_data_i (record),
      .pop_i       (pop),
      .head_valid_o(cpl_valid),
      .head_data_o (burst_regs_cpl_o),
      .count_o     (unused_cpl_count)
  );

  assign burst_regs_cpl_valid_o = cpl_valid;
  assign burst_regs_cpl_write_o = out_ctl_valid_i;
  assign burst_regs_cpl_flags_o = record_flags;

  // Sequence counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q <= '0;
      head_seq_q <= '0;
      done_seq_q <= '0;
      pop_seq_q  <= '0;
      last_seq_q <= '0;
    end else begin
      if (accept) begin
        next_seq_q <= next_seq_q + 1'b1;
        last_seq_q <= next_seq_q;
      end
      if (take) begin
        head_seq_q <= head_seq_q + 1'b1;
      end
      if (out_ctl_valid_i) begin
        done_seq_q <= done_seq_q + 1'b1;
      end
      if (pop) begin
        pop_seq_q <= pop_seq_q + 1'b1;
      end
    end
  end

  assign burst_regs_queued_o      = COUNT_W'(queued);
  assign burst_regs_outstanding_o = COUNT_W'(outstanding);
  assign burst_regs_waiting_o     = COUNT_W'(waiting);
  assign burst_regs_last_seq_o    = last_seq_q;
  assign burst_track_head_seq_o   = head_seq_q;
  assign burst_track_done_seq_o   = done_seq_q;

endmodule
