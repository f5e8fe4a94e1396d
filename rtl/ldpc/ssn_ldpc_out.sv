// Output side of the decoder. Header, group and trailer jobs wait in order in
// a small queue; a group's hard decisions sit in one of two buffers, so the
// next group can decode while this one drains. Each information column of each
// codeword leaves as one beat, with the codeword's slice moved down to lane 0.
module ssn_ldpc_out
  import ssn_pkg::*;
#(
    parameter int unsigned LANES = 384,
    localparam int unsigned SLICES = LANES / Z_MIN,
    localparam int unsigned SLICE_W = $clog2(SLICES),
    localparam int unsigned HD_ADDR_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Jobs in decode order
    input  logic                                job_valid_i,
    output logic                                job_ready_o,
    input  beat_e                               job_kind_i,
    input  ssn_burst_t                          job_burst_i,
    input  logic                                job_buffer_i,
    input  logic       [       3:0]             job_group_cw_i,
    input  logic       [ NCW_W-1:0]             job_cw_base_i,
    input  logic                                job_last_group_i,
    input  logic       [SLICES-1:0]             job_converged_i,
    input  logic       [SLICES-1:0][ITER_W-1:0] job_iters_i,

    // Hard-decision buffers, written by the copy step
    input  logic                 hd_we_i,
    input  logic [HD_ADDR_W-1:0] hd_waddr_i,
    input  logic [    LANES-1:0] hd_wdata_i,
    output logic [          1:0] hd_free_o,

    input logic [SEQ_N-1:0] kill_i,

    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output ssn_hard_t             out_beat_o,
    output logic      [LANES-1:0] out_bits_o
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned SLICE_SHIFT_W = 9;

  typedef struct packed {
    beat_e                         kind;
    ssn_burst_t                    burst;
    logic                          buffer;
    logic [3:0]                    group_cw;
    logic [NCW_W-1:0]              cw_base;
    logic                          last_group;
    logic [SLICES-1:0]             converged;
    logic [SLICES-1:0][ITER_W-1:0] iters;
  } job_t;

  typedef struct packed {
    ssn_hard_t  beat;
    logic [2:0] slice;
  } issue_t;

  typedef struct packed {
    ssn_hard_t        beat;
    logic [LANES-1:0] bits;
  } out_t;

  wire [2:0] unused_job_count;
  wire unused_out_ready;
  job_t job_in;
  job_t job;
  logic job_valid;
  logic job_pop;
  logic [1:0] hd_busy_q;
  logic [3:0] cw_q;
  logic [KB_W-1:0] col_q;
  logic [ITER_W-1:0] iters_max_q;
  logic killed;
  logic [1:0] out_count;
  logic out_push;
  logic out_pop;
  logic credit;
  logic issue;
  logic issue_data;
  logic group_end;
  logic drop_group;
  logic release_buffer;
  issue_t issue_next;
  issue_t stage_q;
  lift_e stage_z_q;
  logic stage_valid_q;
  logic [LANES-1:0] hd_rdata;
  logic [LANES-1:0] slice_bits;
  logic [LANES-1:0] slice_mask;
  logic [SLICE_SHIFT_W-1:0] slice_shift;
  out_t out_in;
  out_t out_head;
  logic [KB_W-1:0] kb;
  logic [ITER_W-1:0] cw_iters;

  assign job_in.kind = job_kind_i;
  assign job_in.burst = job_burst_i;
  assign job_in.buffer = job_buffer_i;
  assign job_in.group_cw = job_group_cw_i;
  assign job_in.cw_base = job_cw_base_i;
  assign job_in.last_group = job_last_group_i;
  assign job_in.converged = job_converged_i;
  assign job_in.iters = job_iters_i;

  ssn_fifo_ram #(
      .WIDTH($bits(job_t)),
      .DEPTH(4)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      .count_o    (unused_job_count)
  );

  ssn_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(2 ** HD_ADDR_W)
  ) u_hd_ram (
      .clk_i  (clk_i),
      .re_i   (issue_data),
      .raddr_i({job.buffer, col_q}),
      .rdata_o(hd_rdata),
      .we_i   (hd_we_i),
      .waddr_i(hd_waddr_i),
      .wdata_i(hd_wdata_i)
  );

  // Beat issue, one per cycle while the output queue has room. A killed
  // burst's remaining codewords are dropped at the next beat boundary.
  assign out_pop = out_valid_o && out_ready_i;
  assign credit = (out_count - (out_pop ? 2'd1 : 2'd0) + (stage_valid_q ? 2'd1 : 2'd0)) <
      2'(OUT_DEPTH);
  assign kb = job.burst.desc.kb;
  assign killed = kill_i[job.burst.seq];
  assign drop_group = job_valid && (job.kind == BEAT_DATA) && killed;
  assign issue = job_valid && credit && !drop_group;
  assign issue_data = issue && (job.kind == BEAT_DATA);
  assign group_end = (col_q == kb - 1'b1) && (cw_q == job.group_cw - 1'b1);
  assign job_pop = drop_group || (issue && ((job.kind != BEAT_DATA) || group_end));
  assign release_buffer = job_valid && (job.kind == BEAT_DATA) && job_pop;
  assign cw_iters = job.iters[cw_q[SLICE_W-1:0]];

  always_comb begin
    issue_next = '0;
    issue_next.beat.kind = job.kind;
    issue_next.beat.burst = job.burst;
    issue_next.slice = cw_q[2:0];
    if (job.kind == BEAT_TRL) begin
      issue_next.beat.burst.iters_max = iters_max_q;
    end
    if (job.kind == BEAT_DATA) begin
      issue_next.beat.cw = job.cw_base + NCW_W'(cw_q);
      issue_next.beat.col = col_q;
      issue_next.beat.last_col = col_q == kb - 1'b1;
      issue_next.beat.last_cw = job.last_group && (cw_q == job.group_cw - 1'b1);
      issue_next.beat.converged = job.converged[cw_q[SLICE_W-1:0]];
      issue_next.beat.iters = cw_iters;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_q <= '0;
      col_q <= '0;
      iters_max_q <= '0;
      hd_busy_q <= '0;
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= issue;
      if (job_pop) begin
        cw_q  <= '0;
        col_q <= '0;
      end else if (issue_data) begin
        if (col_q == kb - 1'b1) begin
          col_q <= '0;
          cw_q  <= cw_q + 1'b1;
        end else begin
          col_q <= col_q + 1'b1;
        end
      end
      if (issue && (job.kind == BEAT_HDR)) begin
        iters_max_q <= '0;
      end else if (issue_data && (cw_iters > iters_max_q)) begin
        iters_max_q <= cw_iters;
      end
      for (int unsigned b = 0; b < 2; b++) begin
        if (job_valid_i && job_ready_o && (job_kind_i == BEAT_DATA) && (job_buffer_i == b[0])) begin
          hd_busy_q[b] <= 1'b1;
        end else if (release_buffer && (job.buffer == b[0])) begin
          hd_busy_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      stage_q <= issue_next;
    end
  end

  // The slice's lift size is a reset copy of the stage's, so the unique case
  // on it never sees an unknown size before the first beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_z_q <= LIFT_48;
    end else if (issue) begin
      stage_z_q <= issue_next.beat.burst.desc.z;
    end
  end

  assign hd_free_o = ~hd_busy_q;

  // Move the codeword's slice down to lane 0
  function automatic logic [LANES-1:0] lane_mask(int unsigned z);
    logic [LANES-1:0] mask;
    mask = '0;
    for (int unsigned r = 0; r < LANES; r++) begin
      mask[r] = r < z;
    end
    return mask;
  endfunction

  assign slice_shift = SLICE_SHIFT_W'(stage_q.slice) * SLICE_SHIFT_W'(Z_MIN) << stage_z_q;

  always_comb begin
    unique case (stage_z_q)
      LIFT_48:  slice_mask = lane_mask(48);
      LIFT_96:  slice_mask = lane_mask(96);
      LIFT_192: slice_mask = lane_mask(192);
      LIFT_384: slice_mask = lane_mask(384);
    endcase
  end

  assign slice_bits = (hd_rdata >> slice_shift) & slice_mask;

  assign out_push = stage_valid_q;
  assign out_in.beat = stage_q.beat;
  assign out_in.bits = (stage_q.beat.kind == BEAT_DATA) ? slice_bits : '0;

  ssn_fifo_ram #(
      .WIDTH($bits(out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (unused_out_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign out_beat_o = out_head.beat;
  assign out_bits_o = out_head.bits;

endmodule
