// Fine timing: cross-correlation of up to 128 candidate useful starts with the
// signs of the preamble's first 64 samples, in blocks of 32. For each block the
// samples stream out of the sync buffer once per antenna, and lane i correlates
// candidate base+32*block+i, fed by a shift register of reference signs. The
// lanes' |C|^2 are summed over the burst's antennas. On multipath we want the
// first path, not the strongest, so the winner is the earliest local peak at or
// above half the largest metric.
module ssn_sync_fine
  import ssn_pkg::*;
  import ssn_sync_pkg::*;
  import ssn_sync_pre_table_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     start_i,
    input logic                     cancel_i,
    input logic  [  BUF_ADDR_W-1:0] base_i,
    input nfft_e                    nfft_i,
    input logic  [    NANT_MAX-1:0] mask_i,
    input logic  [             5:0] shift_i,
    input logic  [FINE_BLOCK_W-1:0] last_block_i,

    output logic                     rd_req_o,
    output logic    [     ANT_W-1:0] rd_ant_o,
    output logic    [BUF_ADDR_W-1:0] rd_addr_o,
    input  logic                     rd_gnt_i,
    input  logic                     rd_valid_i,
    input  ssn_iq_t                  rd_data_i,

    output logic                                done_o,
    output logic [FINE_LANE_W+FINE_BLOCK_W-1:0] best_o
);

  localparam int unsigned READS = FINE_REF_LEN + FINE_LANES - 1;
  localparam int unsigned READ_W = $clog2(READS + 1);

  typedef enum logic [2:0] {
    X_IDLE,
    X_READ,
    X_SQUARE,
    X_NEXT,
    X_ARGMAX
  } state_e;

  state_e state_q;
  logic [FINE_BLOCK_W-1:0] block_q;
  logic [ANT_W-1:0] ant_q;
  logic [READ_W-1:0] req_q;
  logic [READ_W-1:0] resp_q;
  logic [FINE_LANE_W:0] square_q;
  logic [FINE_LANE_W:0] argmax_q;

  logic signed [FINE_LANES-1:0][FINE_ACC_W-1:0] lane_re_q;
  logic signed [FINE_LANES-1:0][FINE_ACC_W-1:0] lane_im_q;
  logic [FINE_LANES-2:0] ref_valid_q;
  logic [FINE_LANES-2:0] ref_i_neg_q;
  logic [FINE_LANES-2:0] ref_q_neg_q;
  logic [FINE_LANES-1:0][FINE_METRIC_W-1:0] metric_q;

  // Next antenna of the mask after ant_q
  logic next_found;
  logic [ANT_W-1:0] next_ant;
  logic first_found;
  logic [ANT_W-1:0] first_ant;
  always_comb begin
    next_found = 1'b0;
    next_ant = '0;
    first_found = 1'b0;
    first_ant = '0;
    for (int a = NANT - 1; a >= 0; a--) begin
      if (mask_i[a]) begin
        first_found = 1'b1;
        first_ant   = ANT_W'(a);
        if (ANT_W'(a) > ant_q) begin
          next_found = 1'b1;
          next_ant   = ANT_W'(a);
        end
      end
    end
  end

  // Requests
  assign rd_req_o  = (state_q == X_READ) && (req_q != READ_W'(READS));
  assign rd_ant_o  = ant_q;
  assign rd_addr_o = base_i + BUF_ADDR_W'({block_q, {FINE_LANE_W{1'b0}}}) + BUF_ADDR_W'(req_q);

  // Reference sign for the sample that returns
  logic ref_in_valid;
  logic ref_in_i_neg;
  logic ref_in_q_neg;
  logic [5:0] ref_index;
  assign ref_index = resp_q[5:0];
  assign ref_in_valid = resp_q < READ_W'(FINE_REF_LEN);
  assign ref_in_i_neg = (nfft_i == NFFT_1024) ? PRE_1024_I_NEG[ref_index] : PRE_512_I_NEG[ref_index];
  assign ref_in_q_neg = (nfft_i == NFFT_1024) ? PRE_1024_Q_NEG[ref_index] : PRE_512_Q_NEG[ref_index];

  logic [FINE_LANES-1:0] ref_valid_next;
  logic [FINE_LANES-1:0] ref_i_neg_next;
  logic [FINE_LANES-1:0] ref_q_neg_next;
  assign ref_valid_next = {ref_valid_q, ref_in_valid};
  assign ref_i_neg_next = {ref_i_neg_q, ref_in_i_neg};
  assign ref_q_neg_next = {ref_q_neg_q, ref_in_q_neg};

  logic signed [FINE_ACC_W-1:0] sample_re;
  logic signed [FINE_ACC_W-1:0] sample_im;
  assign sample_re = FINE_ACC_W'(rd_data_i.i);
  assign sample_im = FINE_ACC_W'(rd_data_i.q);

  // Squaring pipeline: scale, multiply, accumulate
  logic sq_valid_q;
  logic [FINE_LANE_W-1:0] sq_lane_q;
  logic signed [NORM_W-1:0] sq_re_q;
  logic signed [NORM_W-1:0] sq_im_q;
  logic pr_valid_q;
  logic [FINE_LANE_W-1:0] pr_lane_q;
  logic [SQ_W-1:0] pr_sum_q;
  logic [FINE_LANE_W-1:0] square_lane;

  function automatic logic signed [NORM_W-1:0] scale_sat(logic signed [FINE_ACC_W-1:0] value,
                                                         logic [5:0] shift);
    logic signed [FINE_ACC_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > FINE_ACC_W'(2 ** (NORM_W - 1) - 1)) return NORM_W'(2 ** (NORM_W - 1) - 1);
    if (shifted < -FINE_ACC_W'(2 ** (NORM_W - 1) - 1)) return -NORM_W'(2 ** (NORM_W - 1) - 1);
    return shifted[NORM_W-1:0];
  endfunction

  assign square_lane = square_q[FINE_LANE_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_valid_q <= 1'b0;
      pr_valid_q <= 1'b0;
    end else begin
      sq_valid_q <= (state_q == X_SQUARE) && !square_q[FINE_LANE_W];
      pr_valid_q <= sq_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sq_lane_q <= square_lane;
    sq_re_q   <= scale_sat(lane_re_q[square_lane], shift_i);
    sq_im_q   <= scale_sat(lane_im_q[square_lane], shift_i);
    pr_lane_q <= sq_lane_q;
    pr_sum_q  <= SQ_W'(SQ_W'(sq_re_q) * SQ_W'(sq_re_q)) + SQ_W'(SQ_W'(sq_im_q) * SQ_W'(sq_im_q));
  end

  // Peak pick, one candidate per cycle from the latest to the earliest. Going
  // backwards, a new largest metric is always the new first path, so we need no
  // second pass over the candidates.
  logic [FINE_LANE_W-1:0] pick_lane;
  logic pick_valid_q;
  logic [FINE_LANE_W+FINE_BLOCK_W-1:0] pick_index_q;
  logic [FINE_METRIC_W-1:0] pick_metric_q;
  logic [FINE_METRIC_W-1:0] later_metric_q;
  logic [FINE_METRIC_W-1:0] largest_metric_q;
  logic pick_in_margin;
  logic pick_is_peak;
  logic pick_is_largest;

  assign pick_lane = ~argmax_q[FINE_LANE_W-1:0];
  assign pick_in_margin = {pick_metric_q, FINE_MARGIN_SHIFT'(0)} >=
      (FINE_METRIC_W + FINE_MARGIN_SHIFT)'(largest_metric_q);
  assign pick_is_peak = pick_metric_q >= later_metric_q;
  assign pick_is_largest = pick_metric_q > largest_metric_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= (state_q == X_ARGMAX) && !argmax_q[FINE_LANE_W] && !cancel_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == X_ARGMAX) && !argmax_q[FINE_LANE_W]) begin
      pick_index_q  <= {block_q, pick_lane};
      pick_metric_q <= metric_q[pick_lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= X_IDLE;
      block_q <= '0;
      ant_q <= '0;
      req_q <= '0;
      resp_q <= '0;
      square_q <= '0;
      argmax_q <= '0;
      lane_re_q <= '0;
      lane_im_q <= '0;
      ref_valid_q <= '0;
      ref_i_neg_q <= '0;
      ref_q_neg_q <= '0;
      metric_q <= '0;
      later_metric_q <= '0;
      largest_metric_q <= '0;
      best_o <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (pr_valid_q) begin
        metric_q[pr_lane_q] <= metric_q[pr_lane_q] + FINE_METRIC_W'(pr_sum_q);
      end
      if (pick_valid_q) begin
        later_metric_q <= pick_metric_q;
      end
      if (pick_valid_q && pick_is_largest) begin
        largest_metric_q <= pick_metric_q;
      end
      if (pick_valid_q && pick_in_margin && pick_is_peak) begin
        best_o <= pick_index_q;
      end
      if (cancel_i) begin
        state_q <= X_IDLE;
      end else begin
        case (state_q)
          X_IDLE: begin
            if (start_i) begin
              state_q <= first_found ? X_READ : X_ARGMAX;
              block_q <= first_found ? last_block_i : '0;
              ant_q <= first_ant;
              req_q <= '0;
              resp_q <= '0;
              argmax_q <= '0;
              lane_re_q <= '0;
              lane_im_q <= '0;
              ref_valid_q <= '0;
              metric_q <= '0;
              later_metric_q <= '0;
              largest_metric_q <= '0;
              best_o <= '0;
            end
          end
          X_READ: begin
            if (rd_req_o && rd_gnt_i) begin
              req_q <= req_q + 1'b1;
            end
            if (rd_valid_i) begin
              resp_q <= resp_q + 1'b1;
              ref_valid_q <= ref_valid_next[FINE_LANES-2:0];
              ref_i_neg_q <= ref_i_neg_next[FINE_LANES-2:0];
              ref_q_neg_q <= ref_q_neg_next[FINE_LANES-2:0];
              for (int i = 0; i < FINE_LANES; i++) begin
                if (ref_valid_next[i]) begin
                  lane_re_q[i] <= lane_re_q[i] +
                      (ref_i_neg_next[i] ? -sample_re : sample_re) +
                      (ref_q_neg_next[i] ? -sample_im : sample_im);
                  lane_im_q[i] <= lane_im_q[i] +
                      (ref_i_neg_next[i] ? -sample_im : sample_im) -
                      (ref_q_neg_next[i] ? -sample_re : sample_re);
                end
              end
              if (resp_q == READ_W'(READS - 1)) begin
                state_q  <= X_SQUARE;
                square_q <= '0;
              end
            end
          end
          X_SQUARE: begin
            if (!square_q[FINE_LANE_W]) begin
              square_q <= square_q + 1'b1;
            end else if (!sq_valid_q && !pr_valid_q) begin
              state_q <= X_NEXT;
            end
          end
          X_NEXT: begin
            lane_re_q <= '0;
            lane_im_q <= '0;
            ref_valid_q <= '0;
            req_q <= '0;
            resp_q <= '0;
            if (next_found) begin
              ant_q   <= next_ant;
              state_q <= X_READ;
            end else begin
              state_q  <= X_ARGMAX;
              argmax_q <= '0;
            end
          end
          X_ARGMAX: begin
            if (!argmax_q[FINE_LANE_W]) begin
              argmax_q <= argmax_q + 1'b1;
            end else if (block_q != '0) begin
              block_q <= block_q - 1'b1;
              ant_q <= first_ant;
              state_q <= X_READ;
              req_q <= '0;
              resp_q <= '0;
              lane_re_q <= '0;
              lane_im_q <= '0;
              ref_valid_q <= '0;
              metric_q <= '0;
            end else begin
              state_q <= X_IDLE;
              done_o  <= 1'b1;
            end
          end
          default: state_q <= X_IDLE;
        endcase
      end
    end
  end

endmodule
