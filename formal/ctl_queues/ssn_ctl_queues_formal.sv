// Proof harness: descriptor and completion queues of the control unit
module ssn_ctl_queues_formal
  import ssn_pkg::*;
  import ssn_ctl_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 4,
    parameter bit          TAKE_GAP   = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  post_i,
    input ssn_desc_t             desc_i,
    input logic                  pop_i,
    input logic                  abort_i,
    input logic      [SEQ_W-1:0] abort_seq_i,
    input logic                  sync_ready_i,

    input logic                    out_valid_i,
    input ssn_burst_t              out_burst_i,
    input logic       [TIME_W-1:0] t_done_i,
    input logic                    track_aborted_i,
    input logic                    track_timeout_i
);

  localparam int unsigned IDX_W = $clog2(DESC_DEPTH);
  localparam int unsigned CHECK_CYCLES = 3;

  logic                     post_done;
  logic                     post_field;
  logic                     post_full;
  logic                     post_credit;
  logic                     pop_empty;
  logic                     cpl_valid;
  ssn_cpl_t                 cpl_head;
  abort_e                   abort_result;
  logic                     track_abort;
  logic       [COUNT_W-1:0] queued;
  logic       [COUNT_W-1:0] outstanding;
  logic       [COUNT_W-1:0] waiting;
  logic       [  SEQ_W-1:0] last_seq;
  logic       [  SEQ_W-1:0] head_seq;
  logic       [  SEQ_W-1:0] done_seq;
  logic                     cpl_write;
  ssn_flags_t               cpl_flags;
  logic                     sync_valid;
  ssn_burst_t               sync_burst;

  ssn_ctl_burst #(
      .NANT      (2),
      .LANES     (96),
      .DESC_DEPTH(DESC_DEPTH)
  ) u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .regs_burst_post_i        (post_i),
      .regs_burst_desc_i        (desc_i),
      .burst_regs_post_done_o   (post_done),
      .burst_regs_post_field_o  (post_field),
      .burst_regs_post_full_o   (post_full),
      .burst_regs_post_credit_o (post_credit),
      .regs_burst_pop_i         (pop_i),
      .burst_regs_pop_empty_o   (pop_empty),
      .burst_regs_cpl_valid_o   (cpl_valid),
      .burst_regs_cpl_o         (cpl_head),
      .regs_burst_abort_i       (abort_i),
      .regs_burst_abort_seq_i   (abort_seq_i),
      .burst_regs_abort_result_o(abort_result),
      .burst_track_abort_o      (track_abort),
      .burst_regs_queued_o      (queued),
      .burst_regs_outstanding_o (outstanding),
      .burst_regs_waiting_o     (waiting),
      .burst_regs_last_seq_o    (last_seq),
      .burst_track_head_seq_o   (head_seq),
      .burst_track_done_seq_o   (done_seq),
      .burst_regs_cpl_write_o   (cpl_write),
      .burst_regs_cpl_flags_o   (cpl_flags),
      .ctl_sync_valid_o         (sync_valid),
      .ctl_sync_ready_i         (sync_ready_i),
      .ctl_sync_burst_o         (sync_burst),
      .out_ctl_valid_i          (out_valid_i),
      .out_ctl_burst_i          (out_burst_i),
      .track_burst_t_done_i     (t_done_i),
      .track_burst_aborted_i    (track_aborted_i),
      .track_burst_timeout_i    (track_timeout_i)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // Reference counts: accepted, taken, trailers, popped
  logic [SEQ_W-1:0] accepted_q;
  logic [SEQ_W-1:0] taken_q;
  logic [SEQ_W-1:0] trailers_q;
  logic [SEQ_W-1:0] popped_q;
  logic [SEQ_W-1:0] ref_queued;
  logic [SEQ_W-1:0] ref_chain;
  logic [SEQ_W-1:0] ref_waiting;
  logic [SEQ_W-1:0] ref_outstanding;
  logic accept;
  logic take;
  logic pop;

  assign ref_queued = accepted_q - taken_q;
  assign ref_chain = taken_q - trailers_q;
  assign ref_waiting = trailers_q - popped_q;
  assign ref_outstanding = accepted_q - popped_q;

  assign accept = post_done && !post_field && !post_full && !post_credit;
  assign take = sync_valid && sync_ready_i;
  assign pop = pop_i && !pop_empty;

  // Register side: one post at a time, staging held until its verdict
  logic [1:0] check_left_q;
  ssn_desc_t desc_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_left_q <= '0;
    end else if (post_i) begin
      check_left_q <= 2'(CHECK_CYCLES);
    end else if (check_left_q != '0) begin
      check_left_q <= check_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_i) begin
      desc_held_q <= desc_i;
    end
  end

  always_comb begin
    if (rst_ni && check_left_q != '0) begin
      assume (!post_i);
      assume (desc_i == desc_held_q);
    end
  end

  // Sync never takes in two cycles running, and register writes (pops
  // among them) are at least three cycles apart
  logic take_q;
  logic pop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
      pop_q  <= 1'b0;
    end else begin
      take_q <= take;
      pop_q  <= pop_i;
    end
  end

  always_comb begin
    if (rst_ni && take_q && TAKE_GAP) assume (!sync_ready_i);
    if (rst_ni && pop_q) assume (!pop_i);
  end

  // The queues never look at the payload, so a three-bit tag per
  // descriptor and per record is enough to see loss, duplication and order
  localparam int unsigned TAG_W = 3;

  always_comb begin
    assume ((desc_i.slot >> TAG_W) == '0);
    assume ((desc_i ^ ssn_desc_t'(desc_i.slot)) == '0);
    assume ((out_burst_i.cfo >> TAG_W) == '0);
    assume (out_burst_i.desc == '0 && out_burst_i.bound == '0 && out_burst_i.bank == '0);
    assume (out_burst_i.start == '0 && out_burst_i.scale == '0 && out_burst_i.power == '0);
    assume (out_burst_i.sync_noise == '0 && out_burst_i.sat_count == '0);
    assume (out_burst_i.noise == '0 && out_burst_i.snr_db == '0 && out_burst_i.iters_max == '0);
    assume (out_burst_i.crc_pass == '0 && out_burst_i.cw_done == '0);
    assume ((t_done_i >> TAG_W) == '0);
  end

  // Chain side: trailers only for bursts in the chain, in order
  always_comb begin
    if (rst_ni && out_valid_i) begin
      assume (ref_chain != '0);
      assume (out_burst_i.seq == trailers_q);
    end
  end

  // Classification of an abort from the reference counts
  abort_e ref_abort;
  logic [SEQ_W-1:0] abort_offset;

  assign abort_offset = abort_seq_i - popped_q;

  always_comb begin
    if ((out_valid_i && out_burst_i.seq == abort_seq_i) || abort_offset < ref_waiting) begin
      ref_abort = ABORT_DONE;
    end else if (abort_offset < ref_waiting + ref_chain) begin
      ref_abort = ABORT_CHAIN;
    end else if (abort_offset < ref_outstanding) begin
      ref_abort = ABORT_QUEUED;
    end else begin
      ref_abort = ABORT_UNKNOWN;
    end
  end

  // Shadow queues indexed by the low sequence bits
  ssn_desc_t desc_shadow_q[DESC_DEPTH];
  logic [DESC_DEPTH-1:0] mark_shadow_q;
  ssn_cpl_t cpl_shadow_q[DESC_DEPTH];
  ssn_cpl_t ref_record;
  logic ref_mark;

  always_comb begin
    ref_record.seq = out_burst_i.seq;
    ref_record.flags = out_burst_i.flags;
    ref_record.flags.aborted = out_burst_i.flags.aborted | track_aborted_i;
    ref_record.flags.timeout = out_burst_i.flags.timeout | track_timeout_i;
    ref_record.slot = out_burst_i.desc.slot;
    ref_record.iters_max = out_burst_i.iters_max;
    ref_record.crc_pass = out_burst_i.crc_pass;
    ref_record.cw_done = out_burst_i.cw_done;
    ref_record.snr_db = out_burst_i.snr_db;
    ref_record.cfo = out_burst_i.cfo;
    ref_record.t_done = t_done_i;
    ref_record.noise = out_burst_i.noise;
    ref_record.sat_count = out_burst_i.sat_count;
  end

  assign ref_mark = mark_shadow_q[taken_q[IDX_W-1:0]] ||
      (abort_i && ref_abort == ABORT_QUEUED && abort_seq_i == taken_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q    <= '0;
      taken_q       <= '0;
      trailers_q    <= '0;
      popped_q      <= '0;
      mark_shadow_q <= '0;
    end else begin
      if (abort_i && ref_abort == ABORT_QUEUED) begin
        mark_shadow_q[abort_seq_i[IDX_W-1:0]] <= 1'b1;
      end
      if (accept) begin
        accepted_q <= accepted_q + 1'b1;
        mark_shadow_q[accepted_q[IDX_W-1:0]] <= 1'b0;
      end
      if (take) begin
        taken_q <= taken_q + 1'b1;
      end
      if (out_valid_i) begin
        trailers_q <= trailers_q + 1'b1;
      end
      if (pop) begin
        popped_q <= popped_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      desc_shadow_q[accepted_q[IDX_W-1:0]] <= desc_i;
    end
    if (out_valid_i) begin
      cpl_shadow_q[trailers_q[IDX_W-1:0]] <= ref_record;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // credit rule
      assert (32'(ref_outstanding) <= DESC_DEPTH);
      assert (!out_valid_i || 32'(ref_waiting) < DESC_DEPTH);
      assert (queued == COUNT_W'(ref_queued));
      assert (outstanding == COUNT_W'(ref_outstanding));
      assert (waiting == COUNT_W'(ref_waiting));
      assert (!post_done || post_full == (32'(ref_queued) >= DESC_DEPTH));
      assert (!post_done || post_credit == (32'(ref_outstanding) >= DESC_DEPTH));

      // verdict a fixed time after the post
      assert (post_done == (check_left_q == 2'd1));

      // descriptors leave in post order, each once, offered as soon as queued
      assert (sync_valid == (ref_queued != '0));
      assert (!sync_valid || sync_burst.seq == taken_q);
      assert (!sync_valid || sync_burst.desc == desc_shadow_q[taken_q[IDX_W-1:0]]);
      assert (!sync_valid || sync_burst.flags.aborted == ref_mark);
      assert (head_seq == taken_q && done_seq == trailers_q);
      assert (!accept || last_seq == accepted_q - 1'b1 || accepted_q == '0);

      // aborts
      assert (!abort_i || abort_result == ref_abort);
      assert (track_abort == (abort_i && ref_abort == ABORT_CHAIN));

      // completions: one per trailer, popped in order, nothing lost
      assert (cpl_write == out_valid_i);
      assert (!out_valid_i || cpl_flags == ref_record.flags);
      assert (cpl_valid == (ref_waiting != '0));
      assert (pop_empty == (ref_waiting == '0));
      assert (!cpl_valid || cpl_head == cpl_shadow_q[popped_q[IDX_W-1:0]]);
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (post_done && post_full);
      cover (post_done && !post_full && post_credit);
      cover (take && sync_burst.flags.aborted);
      cover (pop && 32'(ref_waiting) == DESC_DEPTH - 1);
      cover (take && accepted_q == 8'd5);
    end
  end

endmodule
