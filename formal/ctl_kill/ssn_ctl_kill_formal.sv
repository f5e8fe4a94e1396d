// Proof harness: kill and drop bits of the control unit
module ssn_ctl_kill_formal
  import ssn_pkg::*;
  import ssn_ctl_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 4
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
    input ssn_time_t               time_i,
    input logic                    sched_valid_i,
    input logic       [ SEQ_W-1:0] sched_seq_i,
    input logic       [TIME_W-1:0] sched_last_i,
    input logic       [TIME_W-1:0] timeout_i,
    input logic                    overrun_i,
    input logic       [ SEQ_W-1:0] overrun_seq_i
);

  logic [TIME_W-1:0] t_done_i;
  logic              track_aborted_i;
  logic              track_timeout_i;
  logic [ SEQ_N-1:0] kill;
  logic [ SEQ_N-1:0] drop;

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

  ssn_ctl_track #(
      .DESC_DEPTH(DESC_DEPTH)
  ) u_track (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .ingress_ctl_time_i       (time_i),
      .sync_ctl_sched_valid_i   (sched_valid_i),
      .sync_ctl_sched_seq_i     (sched_seq_i),
      .sync_ctl_sched_last_i    (sched_last_i),
      .regs_track_timeout_i     (timeout_i),
      .burst_track_head_seq_i   (head_seq),
      .burst_track_done_seq_i   (done_seq),
      .burst_track_abort_i      (track_abort),
      .burst_track_abort_seq_i  (abort_seq_i),
      .out_ctl_valid_i          (out_valid_i),
      .out_ctl_seq_i            (out_burst_i.seq),
      .ingress_ctl_overrun_i    (overrun_i),
      .ingress_ctl_overrun_seq_i(overrun_seq_i),
      .track_burst_t_done_o     (t_done_i),
      .track_burst_aborted_o    (track_aborted_i),
      .track_burst_timeout_o    (track_timeout_i),
      .ctl_kill_o               (kill),
      .ctl_drop_o               (drop)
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
    if (rst_ni && take_q) assume (!sync_ready_i);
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
  end

  // Chain side: trailers only for bursts in the chain, in order
  always_comb begin
    if (rst_ni && out_valid_i) begin
      assume (ref_chain != '0);
      assume (out_burst_i.seq == trailers_q);
    end
  end

  // Sync reports each burst in the chain once, in order; short timeouts and
  // a sample count that moves by at most one keep the deadlines in reach
  logic [ SEQ_W-1:0] scheduled_q;
  logic [TIME_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scheduled_q <= '0;
      count_q     <= '0;
    end else begin
      if (sched_valid_i) scheduled_q <= scheduled_q + 1'b1;
      count_q <= time_i.count;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (sched_valid_i) begin
        assume (sched_seq_i == scheduled_q);
        assume (scheduled_q != taken_q);
        assume ((sched_last_i >> 3) == '0);
      end
      assume ((timeout_i >> 3) == '0);
      assume (time_i.count == count_q || time_i.count == count_q + 1'b1);
      assume ((time_i.count >> 5) == '0);
      assume (time_i.slot == '0 && time_i.sample == '0);
    end
  end

  // Kill bits seen by the chain
  logic [SEQ_N-1:0] chain_mask;
  logic [SEQ_N-1:0] kill_q;
  logic [SEQ_N-1:0] drop_q;
  logic [SEQ_N-1:0] chain_mask_q;
  logic overrun_q;
  logic [SEQ_W-1:0] overrun_seq_q;
  logic trailer_q;
  logic [SEQ_W-1:0] trailer_seq_q;
  logic abort_at_trailer_q;

  always_comb begin
    for (int s = 0; s < SEQ_N; s++) begin
      chain_mask[s] = (SEQ_W'(s) - trailers_q) < ref_chain;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      taken_q <= '0;
      trailers_q <= '0;
      popped_q <= '0;
      kill_q <= '0;
      drop_q <= '0;
      chain_mask_q <= '0;
      overrun_q <= 1'b0;
      overrun_seq_q <= '0;
      trailer_q <= 1'b0;
      trailer_seq_q <= '0;
      abort_at_trailer_q <= 1'b0;
    end else begin
      if (accept) accepted_q <= accepted_q + 1'b1;
      if (take) taken_q <= taken_q + 1'b1;
      if (out_valid_i) trailers_q <= trailers_q + 1'b1;
      if (pop) popped_q <= popped_q + 1'b1;
      kill_q <= kill;
      drop_q <= drop;
      chain_mask_q <= chain_mask;
      overrun_q <= overrun_i;
      overrun_seq_q <= overrun_seq_i;
      trailer_q <= out_valid_i;
      trailer_seq_q <= out_burst_i.seq;
      abort_at_trailer_q <= out_valid_i && abort_i && abort_seq_i == out_burst_i.seq;
    end
  end

  logic overrun_met_trailer_q;
  assign overrun_met_trailer_q = overrun_q && trailer_q && trailer_seq_q == overrun_seq_q;

  // Properties
  always_comb begin
    if (rst_ni) begin
      // set only in the chain
      assert ((kill & ~chain_mask) == '0);

      // held until the trailer arrives
      assert ((kill_q & ~kill) == '0 ||
              (trailer_q && (kill_q & ~kill) == (SEQ_N'(1) << trailer_seq_q)));

      // clear after the trailer
      assert (!trailer_q || !kill[trailer_seq_q]);

      // an abort that meets the trailer reports completion and kills nothing
      if (out_valid_i && abort_i && abort_seq_i == out_burst_i.seq) begin
        assert (abort_result == ABORT_DONE);
        assert (!track_abort);
      end
      assert (!abort_at_trailer_q || !kill[trailer_seq_q]);

      // an abort of a burst in the chain kills it in the next cycle
      assert (!track_abort || abort_result == ABORT_CHAIN);

      // drop bits: only in the chain, held until the trailer, clear after it
      assert ((drop & ~chain_mask) == '0);
      assert ((drop_q & ~drop) == '0 ||
              (trailer_q && (drop_q & ~drop) == (SEQ_N'(1) << trailer_seq_q)));
      assert (!trailer_q || !drop[trailer_seq_q]);

      // set only by an overrun of that burst, and always by one in the chain
      // unless its trailer came in the same cycle
      assert ((drop & ~drop_q & ~(overrun_q ? (SEQ_N'(1) << overrun_seq_q) : '0)) == '0);
      if (overrun_q && chain_mask_q[overrun_seq_q] && !overrun_met_trailer_q) begin
        assert (drop[overrun_seq_q]);
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (trailer_q && kill_q[trailer_seq_q]);
      cover (abort_at_trailer_q);
      cover (track_timeout_i && out_valid_i);
      cover (track_abort && !out_valid_i);
      cover (trailer_q && drop_q[trailer_seq_q]);
      cover (overrun_met_trailer_q && chain_mask_q[overrun_seq_q]);
    end
  end

  logic unused;
  assign unused = ^{post_field, pop_empty, cpl_valid, cpl_head, queued, outstanding, waiting,
                    last_seq, cpl_write, cpl_flags, sync_burst, post_full, post_credit};

endmodule
