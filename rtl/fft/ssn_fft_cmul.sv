// Twiddle multiply after the second butterfly of a radix-2^2 pair. The
// exponent comes from the sample's position and the factor from a
// quarter-wave table, then four two-stage multipliers form the products and a
// last stage sums and rounds them. Five stages deep, with no enable: a
// sample's tag travels beside it and only the position counter moves on the
// input valid.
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
  localparam int unsigned PROD_W = TW_W + W_IN;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned ROUND = 1 << (TW_FRAC - 1);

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

  // Stages 3 and 4: the four products, the data as the wider operand
  logic [PROD_W-1:0] p4_rr;
  logic [PROD_W-1:0] p4_ii;
  logic [PROD_W-1:0] p4_ri;
  logic [PROD_W-1:0] p4_ir;

  ssn_mul #(
      .A_W(TW_W),
      .B_W(W_IN)
  ) u_mul_rr (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (w_re_q),
      .b_i  (a2_re_q),
      .p_o  (p4_rr)
  );

  ssn_mul #(
      .A_W(TW_W),
      .B_W(W_IN)
  ) u_mul_ii (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (w_im_q),
      .b_i  (a2_im_q),
      .p_o  (p4_ii)
  );

  ssn_mul #(
      .A_W(TW_W),
      .B_W(W_IN)
  ) u_mul_ri (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (w_im_q),
      .b_i  (a2_re_q),
      .p_o  (p4_ri)
  );

  ssn_mul #(
      .A_W(TW_W),
      .B_W(W_IN)
  ) u_mul_ir (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (w_re_q),
      .b_i  (a2_im_q),
      .p_o  (p4_ir)
  );

  // Stage 5: sums, rounded to nearest, fraction dropped
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  assign sum_re = SUM_W'($signed(p4_rr)) - SUM_W'($signed(p4_ii)) + SUM_W'(ROUND);
  assign sum_im = SUM_W'($signed(p4_ri)) + SUM_W'($signed(p4_ir)) + SUM_W'(ROUND);

  always_ff @(posedge clk_i) begin
    y_re_o <= W_OUT'(sum_re >>> TW_FRAC);
    y_im_o <= W_OUT'(sum_im >>> TW_FRAC);
  end

endmodule
