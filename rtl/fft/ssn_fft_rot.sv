// Trivial rotation by -j ahead of the second butterfly of a radix-2^2 pair,
// applied to the last quarter of every block of the pair
module ssn_fft_rot
  import ssn_fft_pkg::*;
#(
    parameter int unsigned STAGE = 1,
    parameter int unsigned W = 17
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                n1024_i,
    input  logic                l2_i,
    input  fft_tag_t            x_tag_i,
    input  logic signed [W-1:0] x_re_i,
    input  logic signed [W-1:0] x_im_i,
    output fft_tag_t            y_tag_o,
    output logic signed [W-1:0] y_re_o,
    output logic signed [W-1:0] y_im_o
);

  localparam int unsigned HIGH_BIT = STAGES - STAGE;
  localparam int unsigned LOW_BIT = STAGES - 1 - STAGE;

  logic [OUT_POS_W-1:0] pos_q;
  logic [OUT_POS_W-1:0] pos;
  logic [OUT_POS_W-1:0] init_pos;
  logic [OUT_POS_W-1:0] lane_pos;
  logic high;
  logic rotate;

  assign init_pos = unit_init(int'(bf_delay_before(STAGE)), n1024_i, l2_i);
  assign pos = x_tag_i.first ? init_pos : pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
    end else if (x_tag_i.valid) begin
      pos_q <= pos + 1'b1;
    end
  end

  // At 512 points the first pair has no upper bit, so nothing rotates there
  assign lane_pos = l2_i ? (pos >> 1) : pos;
  assign high = (HIGH_BIT == STAGES - 1) ? (lane_pos[HIGH_BIT] && n1024_i) : lane_pos[HIGH_BIT];
  assign rotate = high && lane_pos[LOW_BIT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_tag_o <= '0;
    end else begin
      y_tag_o <= x_tag_i;
    end
  end

  always_ff @(posedge clk_i) begin
    y_re_o <= rotate ? x_im_i : x_re_i;
    y_im_o <= rotate ? -x_re_i : x_im_i;
  end

endmodule
