// Burst timing and kill bits. Schedule entries from sync wait in order until
// the sample count passes their last sample, which stamps the cycle in a
// table indexed by the low sequence bits (outstanding bursts never share an
// index). The timeout walks the bursts in the chain in order and looks only at
// the oldest one not yet killed; its stamp is registered, so a kill lands
// at the earliest two cycles after the stamp. Drop bits follow a history
// overrun of a burst in the chain the way kill bits follow its abort. The
// trailer of a burst clears both bits and wins over an abort, timeout or
// overrun of that burst in its cycle.
module ssn_ctl_track
  import ssn_pkg::*;
  import ssn_ctl_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input ssn_time_t              ingress_ctl_time_i,
    input logic                   sync_ctl_sched_valid_i,
    input logic      [ SEQ_W-1:0] sync_ctl_sched_seq_i,
    input logic      [TIME_W-1:0] sync_ctl_sched_last_i,
    input logic      [TIME_W-1:0] regs_track_timeout_i,

    input logic [SEQ_W-1:0] burst_track_head_seq_i,
    input logic [SEQ_W-1:0] burst_track_done_seq_i,

    input logic             burst_track_abort_i,
    input logic [SEQ_W-1:0] burst_track_abort_seq_i,

    input logic             out_ctl_valid_i,
    input logic [SEQ_W-1:0] out_ctl_seq_i,

    input logic             ingress_ctl_overrun_i,
    input logic [SEQ_W-1:0] ingress_ctl_overrun_seq_i,

    output logic [TIME_W-1:0] track_burst_t_done_o,
    output logic              track_burst_aborted_o,
    output logic              track_burst_timeout_o,

    output logic [SEQ_N-1:0] ctl_kill_o,
    output logic [SEQ_N-1:0] ctl_drop_o
);

  localparam int unsigned IDX_W = (DESC_DEPTH > 1) ? $clog2(DESC_DEPTH) : 1;
  localparam int unsigned ENTRIES = 1 << IDX_W;

  logic [TIME_W-1:0] cycle_q;
  logic [ENTRIES-1:0][TIME_W-1:0] stamp_q;
  logic [ENTRIES-1:0] stamped_q;
  logic [ENTRIES-1:0] why_abort_q;
  logic [ENTRIES-1:0] why_timeout_q;
  logic [SEQ_N-1:0] kill_q;
  logic [SEQ_N-1:0] drop_q;

  logic [SEQ_W-1:0] chain_count;
  logic [IDX_W-1:0] trailer_idx;

  assign chain_count = burst_track_head_seq_i - burst_track_done_seq_i;
  assign trailer_idx = burst_track_done_seq_i[IDX_W-1:0];

  function automatic logic in_chain(logic [SEQ_W-1:0] seq, logic [SEQ_W-1:0] done_seq,
                                    logic [SEQ_W-1:0] count);
    return (seq - done_seq) < count;
  endfunction

  // Schedule queue
  ssn_sched_t sched_push;
  ssn_sched_t sched_head;
  logic sched_valid;
  logic sched_pop;
  logic sched_live;
  logic [TIME_W-1:0] sched_since;
  logic sched_arrived;
  logic sched_waited_q;
  logic stamp;
  logic [IDX_W-1:0] stamp_idx;
  wire [$clog2(DESC_DEPTH+1)-1:0] unused_sched_count;

  assign sched_push.seq  = sync_ctl_sched_seq_i;
  assign sched_push.last = sync_ctl_sched_last_i;

  ssn_ctl_queue #(
      .WIDTH($bits(ssn_sched_t)),
      .DEPTH(DESC_DEPTH)
  ) u_sched (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (sync_ctl_sched_valid_i),
      .push_data_i (sched_push),
      .pop_i       (sched_pop),
      .head_valid_o(sched_valid),
      .head_data_o (sched_head),
      .count_o     (unused_sched_count)
  );

  // An entry whose burst already completed is dropped unstamped. The count
  // holds the sets taken, so the last sample has arrived once it exceeds the
  // sample's index, that is once count - last - 1 is not negative.
  assign sched_live = in_chain(sched_head.seq, burst_track_done_seq_i, chain_count);
  assign sched_since = ingress_ctl_time_i.count + ~sched_head.last;
  assign sched_arrived = !sched_since[TIME_W-1];
  assign sched_pop = sched_valid && (!sched_live || sched_arrived);
  assign stamp = sched_valid && sched_live && sched_arrived;
  assign stamp_idx = sched_head.seq[IDX_W-1:0];

  // An entry that waited at the head saw its sample arrive now, which is
  // PORT_CTL_LAG cycles after the sample's port cycle, so its stamp is moved
  // back by that much. One that arrived on reaching the head (a burst without
  // data) is stamped as it is.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_waited_q <= 1'b0;
    end else begin
      sched_waited_q <= sched_valid && sched_live && !sched_arrived;
    end
  end

  // Timeout walker
  logic [SEQ_W-1:0] walk_seq_q;
  logic [SEQ_W-1:0] walk_tag_q;
  logic [IDX_W-1:0] walk_idx;
  logic walk_live;
  logic walk_armed_q;
  logic [TIME_W-1:0] walk_stamp_q;
  logic [TIME_W-1:0] walk_limit_q;
  logic walk_trailer;
  logic walk_killed;
  logic [TIME_W-1:0] walk_overdue;
  logic expire;
  logic walk_advance;

  assign walk_idx = walk_seq_q[IDX_W-1:0];
  assign walk_live = in_chain(walk_seq_q, burst_track_done_seq_i, chain_count);
  assign walk_trailer = out_ctl_valid_i && (out_ctl_seq_i == walk_seq_q);
  assign walk_killed = kill_q[walk_seq_q];
  assign walk_overdue = walk_limit_q - walk_stamp_q;
  assign expire = walk_live && walk_armed_q && (walk_tag_q == walk_seq_q) && !walk_killed &&
      !walk_trailer && !walk_overdue[TIME_W-1];
  assign walk_advance = walk_live && (walk_trailer || walk_killed || expire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_seq_q   <= '0;
      walk_tag_q   <= '0;
      walk_armed_q <= 1'b0;
    end else begin
      if (walk_advance) begin
        walk_seq_q <= walk_seq_q + 1'b1;
      end
      walk_tag_q   <= walk_seq_q;
      walk_armed_q <= stamped_q[walk_idx] && (regs_track_timeout_i != '0);
    end
  end

  // The timeout is taken off the cycle count rather than added to the stamp,
  // so that the stamp's read and the add fall in different cycles. The limit
  // is one ahead of the count because it is compared a cycle later.
  always_ff @(posedge clk_i) begin
    walk_stamp_q <= stamp_q[walk_idx];
    walk_limit_q <= cycle_q + TIME_W'(1) - regs_track_timeout_i;
  end

  // The abort request already excludes a burst whose trailer arrives now
  logic abort_kill;
  assign abort_kill = burst_track_abort_i;

  logic overrun_live;
  assign overrun_live = ingress_ctl_overrun_i && in_chain(
      ingress_ctl_overrun_seq_i, burst_track_done_seq_i, chain_count
  );

  // Stamp table, reasons, kill and drop bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q       <= '0;
      stamped_q     <= '0;
      why_abort_q   <= '0;
      why_timeout_q <= '0;
      kill_q        <= '0;
      drop_q        <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (stamp) begin
        stamped_q[stamp_idx] <= 1'b1;
      end
      if (abort_kill) begin
        kill_q[burst_track_abort_seq_i] <= 1'b1;
        why_abort_q[burst_track_abort_seq_i[IDX_W-1:0]] <= 1'b1;
      end
      if (expire) begin
        kill_q[walk_seq_q] <= 1'b1;
        why_timeout_q[walk_idx] <= 1'b1;
      end
      if (overrun_live) begin
        drop_q[ingress_ctl_overrun_seq_i] <= 1'b1;
      end
      if (out_ctl_valid_i) begin
        kill_q[out_ctl_seq_i]      <= 1'b0;
        drop_q[out_ctl_seq_i]      <= 1'b0;
        stamped_q[trailer_idx]     <= 1'b0;
        why_abort_q[trailer_idx]   <= 1'b0;
        why_timeout_q[trailer_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stamp) begin
      stamp_q[stamp_idx] <= sched_waited_q ? cycle_q - TIME_W'(PORT_CTL_LAG) : cycle_q;
    end
  end

  // Results for the trailer that arrives now
  assign track_burst_t_done_o = stamped_q[trailer_idx] ? (cycle_q - stamp_q[trailer_idx]) : '0;
  assign track_burst_aborted_o = why_abort_q[trailer_idx];
  assign track_burst_timeout_o = why_timeout_q[trailer_idx];
  assign ctl_kill_o = kill_q;
  assign ctl_drop_o = drop_q;

  wire [SLOT_W+SLOT_SAMPLE_W-1:0] unused_time;
  assign unused_time = {ingress_ctl_time_i.slot, ingress_ctl_time_i.sample};

endmodule
