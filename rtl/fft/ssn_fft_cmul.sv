// Twiddle multiply after the second butterfly of a radix-2^2 pair. The
// exponent comes from the sample's position, the factor from a quarter-wave
// table, and the product is split into high and low halves of the data and
// of the twiddle, so that no cycle holds more than one narrow multiply or one
// add. Six stages deep, with no enable: a sample's tag travels beside it and
// only the position counter moves on the input valid.
module ssn_fft_cmul
  import ssn_pkg::*;
  import ssn_fft_pkg::*;
  import ssn_fft_twiddle_pkg::*;
#(
    parameter int unsigned STAGE = 1,
    parameter int unsigned W_IN  = 18,
    parameter int unsigned W_OUT = 19
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    n1024_i,
    input  logic                    l2_i,
    input  fft_tag_t                x_tag_i,
    input  logic signed [ W_IN-1:0] x_re_i,
    input  logic signed [ W_IN-1:0] x_im_i,
    output fft_tag_t                y_tag_o,
    output logic signed [W_OUT-1:0] y_re_o,
    output logic signed [W_OUT-1:0] y_im_o
);

  localparam int unsigned HIGH_BIT = STAGES - STAGE;
  localparam int unsigned LOW_BIT = STAGES - 1 - STAGE;
  localparam int unsigned N3_W = LOW_BIT;
  localparam int unsigned EXP_W = LOG2_NFFT_MAX;
  localparam int unsigned HI_W = W_IN - SPLIT_W;
  localparam int unsigned PROD_HI_W = HI_W + TW_W;
  localparam int unsigned PROD_LO_W = SPLIT_W + 1 + TW_W + 1;
  localparam int unsigned ACC_W = PROD_HI_W + 1;
  localparam int unsigned ROUND = 1 << (TW_FRAC - 1);
  localparam int unsigned TW_LO_W = TW_W / 2;
  localparam int unsigned TW_HI_W = TW_W - TW_LO_W;

  logic [OUT_POS_W-1:0] pos_q;
  logic [OUT_POS_W-1:0] pos;
  logic [OUT_POS_W-1:0] init_pos;
  logic [OUT_POS_W-1:0] lane_pos;
  logic k1;
  logic k2;
  logic [N3_W-1:0] n3;
  logic [EXP_W-1:0] exponent;

  assign init_pos = unit_init(int'(bf_delay_before(STAGE + 1)), n1024_i, l2_i);
  assign pos = x_tag_i.first ? init_pos : pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
    end else if (x_tag_i.valid) begin
      pos_q <= pos + 1'b1;
    end
  end

  // Tags
  fft_tag_t [CMUL_LAT-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[CMUL_LAT-2:0], x_tag_i};
    end
  end

  assign y_tag_o = tag_q[CMUL_LAT-1];

  // Exponent n3*(k1 + 2*k2) in steps of 1024/M
  assign lane_pos = l2_i ? (pos >> 1) : pos;
  assign k1 = (HIGH_BIT == STAGES - 1) ? (lane_pos[HIGH_BIT] && n1024_i) : lane_pos[HIGH_BIT];
  assign k2 = lane_pos[LOW_BIT];
  assign n3 = lane_pos[N3_W-1:0];
  assign exponent = EXP_W'(((k1 ? EXP_W'(n3) : '0) + (k2 ? EXP_W'(n3) << 1 : '0)) << (STAGE - 1));

  // Stage 1: table lookup
  logic signed [W_IN-1:0] a1_re_q;
  logic signed [W_IN-1:0] a1_im_q;
  tw_entry_t entry_q;
  logic [1:0] quadrant_q;

  always_ff @(posedge clk_i) begin
    a1_re_q <= x_re_i;
    a1_im_q <= x_im_i;
    entry_q <= twiddle(exponent[TW_INDEX_W-1:0]);
    quadrant_q <= exponent[EXP_W-1:TW_INDEX_W];
  end

  // Stage 2: quadrant, exp(-j*theta) times (-j)^quadrant
  logic signed [W_IN-1:0] a2_re_q;
  logic signed [W_IN-1:0] a2_im_q;
  logic signed [TW_W-1:0] w_re_q;
  logic signed [TW_W-1:0] w_im_q;
  logic signed [TW_W-1:0] cos_s;
  logic signed [TW_W-1:0] sin_s;

  assign cos_s = TW_W'(entry_q.cos);
  assign sin_s = TW_W'(entry_q.sin);

  always_ff @(posedge clk_i) begin
    a2_re_q <= a1_re_q;
    a2_im_q <= a1_im_q;
    case (quadrant_q)
      2'd1: begin
        w_re_q <= -sin_s;
        w_im_q <= -cos_s;
      end
      2'd2: begin
        w_re_q <= -cos_s;
        w_im_q <= sin_s;
      end
      default: begin
        w_re_q <= cos_s;
        w_im_q <= -sin_s;
      end
    endcase
  end

  // Stage 3: partial products of the data halves with the twiddle halves
  logic signed [HI_W-1:0] re_hi;
  logic signed [HI_W-1:0] im_hi;
  logic signed [SPLIT_W:0] re_lo;
  logic signed [SPLIT_W:0] im_lo;
  logic signed [TW_HI_W-1:0] w_re_hi;
  logic signed [TW_HI_W-1:0] w_im_hi;
  logic signed [TW_LO_W:0] w_re_lo;
  logic signed [TW_LO_W:0] w_im_lo;

  assign re_hi   = a2_re_q[W_IN-1:SPLIT_W];
  assign im_hi   = a2_im_q[W_IN-1:SPLIT_W];
  assign re_lo   = $signed({1'b0, a2_re_q[SPLIT_W-1:0]});
  assign im_lo   = $signed({1'b0, a2_im_q[SPLIT_W-1:0]});
  assign w_re_hi = w_re_q[TW_W-1:TW_LO_W];
  assign w_im_hi = w_im_q[TW_W-1:TW_LO_W];
  assign w_re_lo = $signed({1'b0, w_re_q[TW_LO_W-1:0]});
  assign w_im_lo = $signed({1'b0, w_im_q[TW_LO_W-1:0]});

  // Index 0 takes the twiddle's high half, index 1 its low half
  logic signed [1:0][PROD_HI_W-1:0] rr_hi_p_q;
  logic signed [1:0][PROD_HI_W-1:0] ii_hi_p_q;
  logic signed [1:0][PROD_HI_W-1:0] ri_hi_p_q;
  logic signed [1:0][PROD_HI_W-1:0] ir_hi_p_q;
  logic signed [1:0][PROD_LO_W-1:0] rr_lo_p_q;
  logic signed [1:0][PROD_LO_W-1:0] ii_lo_p_q;
  logic signed [1:0][PROD_LO_W-1:0] ri_lo_p_q;
  logic signed [1:0][PROD_LO_W-1:0] ir_lo_p_q;

  always_ff @(posedge clk_i) begin
    rr_hi_p_q[0] <= PROD_HI_W'(re_hi * w_re_hi);
    rr_hi_p_q[1] <= PROD_HI_W'(re_hi * w_re_lo);
    ii_hi_p_q[0] <= PROD_HI_W'(im_hi * w_im_hi);
    ii_hi_p_q[1] <= PROD_HI_W'(im_hi * w_im_lo);
    ri_hi_p_q[0] <= PROD_HI_W'(re_hi * w_im_hi);
    ri_hi_p_q[1] <= PROD_HI_W'(re_hi * w_im_lo);
    ir_hi_p_q[0] <= PROD_HI_W'(im_hi * w_re_hi);
    ir_hi_p_q[1] <= PROD_HI_W'(im_hi * w_re_lo);
    rr_lo_p_q[0] <= PROD_LO_W'(re_lo * w_re_hi);
    rr_lo_p_q[1] <= PROD_LO_W'(re_lo * w_re_lo);
    ii_lo_p_q[0] <= PROD_LO_W'(im_lo * w_im_hi);
    ii_lo_p_q[1] <= PROD_LO_W'(im_lo * w_im_lo);
    ri_lo_p_q[0] <= PROD_LO_W'(re_lo * w_im_hi);
    ri_lo_p_q[1] <= PROD_LO_W'(re_lo * w_im_lo);
    ir_lo_p_q[0] <= PROD_LO_W'(im_lo * w_re_hi);
    ir_lo_p_q[1] <= PROD_LO_W'(im_lo * w_re_lo);
  end

  // Stage 4: each product joined from its two halves
  logic signed [PROD_HI_W-1:0] rr_hi_q;
  logic signed [PROD_HI_W-1:0] ii_hi_q;
  logic signed [PROD_HI_W-1:0] ri_hi_q;
  logic signed [PROD_HI_W-1:0] ir_hi_q;
  logic signed [PROD_LO_W-1:0] rr_lo_q;
  logic signed [PROD_LO_W-1:0] ii_lo_q;
  logic signed [PROD_LO_W-1:0] ri_lo_q;
  logic signed [PROD_LO_W-1:0] ir_lo_q;

  function automatic logic signed [PROD_HI_W-1:0] join_hi(logic signed [1:0][PROD_HI_W-1:0] parts);
    return (PROD_HI_W'($signed(parts[0])) <<< TW_LO_W) + PROD_HI_W'($signed(parts[1]));
  endfunction

  function automatic logic signed [PROD_LO_W-1:0] join_lo(logic signed [1:0][PROD_LO_W-1:0] parts);
    return (PROD_LO_W'($signed(parts[0])) <<< TW_LO_W) + PROD_LO_W'($signed(parts[1]));
  endfunction

  always_ff @(posedge clk_i) begin
    rr_hi_q <= join_hi(rr_hi_p_q);
    ii_hi_q <= join_hi(ii_hi_p_q);
    ri_hi_q <= join_hi(ri_hi_p_q);
    ir_hi_q <= join_hi(ir_hi_p_q);
    // The rounding constant rides in the low products
    rr_lo_q <= join_lo(rr_lo_p_q) + PROD_LO_W'(ROUND);
    ii_lo_q <= join_lo(ii_lo_p_q);
    ri_lo_q <= join_lo(ri_lo_p_q) + PROD_LO_W'(ROUND);
    ir_lo_q <= join_lo(ir_lo_p_q);
  end

  // Stage 5: real and imaginary sums of each half
  logic signed [  ACC_W-1:0] sum_re_hi_q;
  logic signed [  ACC_W-1:0] sum_im_hi_q;
  logic signed [PROD_LO_W:0] sum_re_lo_q;
  logic signed [PROD_LO_W:0] sum_im_lo_q;

  always_ff @(posedge clk_i) begin
    sum_re_hi_q <= ACC_W'(rr_hi_q) - ACC_W'(ii_hi_q);
    sum_im_hi_q <= ACC_W'(ri_hi_q) + ACC_W'(ir_hi_q);
    sum_re_lo_q <= (PROD_LO_W + 1)'(rr_lo_q) - (PROD_LO_W + 1)'(ii_lo_q);
    sum_im_lo_q <= (PROD_LO_W + 1)'(ri_lo_q) + (PROD_LO_W + 1)'(ir_lo_q);
  end

  // Stage 6: combine and drop the fraction
  localparam int unsigned FULL_W = ACC_W + 1;
  logic signed [FULL_W-1:0] full_re;
  logic signed [FULL_W-1:0] full_im;

  assign full_re = FULL_W'(sum_re_hi_q) + FULL_W'(sum_re_lo_q >>> SPLIT_W);
  assign full_im = FULL_W'(sum_im_hi_q) + FULL_W'(sum_im_lo_q >>> SPLIT_W);

  always_ff @(posedge clk_i) begin
    y_re_o <= W_OUT'(full_re >>> (TW_FRAC - SPLIT_W));
    y_im_o <= W_OUT'(full_im >>> (TW_FRAC - SPLIT_W));
  end

endmodule
