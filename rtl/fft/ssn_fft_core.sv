// Radix-2^2 single-path delay-feedback FFT datapath: ten butterflies, a -j
// rotation ahead of every odd one and a twiddle multiply after it. Every
// sample carries a valid tag and each unit moves on its own input valid, so
// gaps in the input travel down the chain and nothing stalls. The tag of a
// frame's first sample sets each unit's position counter, and at 512 points
// the first butterfly is bypassed.
module ssn_fft_core
  import ssn_fft_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     n1024_i,
    input  logic                     l2_i,
    input  logic        [STAGES-1:0] scale_i,
    input  fft_tag_t                 x_tag_i,
    input  logic signed [  IN_W-1:0] x_re_i,
    input  logic signed [  IN_W-1:0] x_im_i,
    output fft_tag_t                 y_tag_o,
    output logic signed [ OUT_W-1:0] y_re_o,
    output logic signed [ OUT_W-1:0] y_im_o
);

  fft_tag_t in_tag_q;
  logic signed [IN_W-1:0] in_re_q;
  logic signed [IN_W-1:0] in_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tag_q <= '0;
    end else begin
      in_tag_q <= x_tag_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_re_q <= x_re_i;
    in_im_q <= x_im_i;
  end

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int unsigned WI = bf_in_w(s);
    localparam int unsigned WO = bf_out_w(s);
    localparam int unsigned WS = (s == STAGES - 1) ? OUT_W : bf_in_w(s + 1);

    fft_tag_t in_tag;
    logic signed [WI-1:0] in_re;
    logic signed [WI-1:0] in_im;
    fft_tag_t bf_tag;
    logic signed [WO-1:0] bf_re;
    logic signed [WO-1:0] bf_im;
    fft_tag_t out_tag;
    logic signed [WS-1:0] out_re;
    logic signed [WS-1:0] out_im;

    // Butterfly input; the first one sits idle at 512 points
    if (s == 0) begin : g_first
      assign in_tag = n1024_i ? in_tag_q : '0;
      assign in_re  = in_re_q;
      assign in_im  = in_im_q;
    end else if ((s % 2) == 0) begin : g_even
      assign in_tag = g_stage[s-1].out_tag;
      assign in_re  = g_stage[s-1].out_re;
      assign in_im  = g_stage[s-1].out_im;
    end else begin : g_odd
      fft_tag_t rot_tag;
      logic signed [WI-1:0] rot_re;
      logic signed [WI-1:0] rot_im;

      if (s == 1) begin : g_bypass
        assign rot_tag = n1024_i ? g_stage[0].out_tag : in_tag_q;
        assign rot_re  = n1024_i ? g_stage[0].out_re : WI'(in_re_q);
        assign rot_im  = n1024_i ? g_stage[0].out_im : WI'(in_im_q);
      end else begin : g_chain
        assign rot_tag = g_stage[s-1].out_tag;
        assign rot_re  = g_stage[s-1].out_re;
        assign rot_im  = g_stage[s-1].out_im;
      end

      ssn_fft_rot #(
          .STAGE(s),
          .W    (WI)
      ) u_rot (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .n1024_i(n1024_i),
          .l2_i   (l2_i),
          .x_tag_i(rot_tag),
          .x_re_i (rot_re),
          .x_im_i (rot_im),
          .y_tag_o(in_tag),
          .y_re_o (in_re),
          .y_im_o (in_im)
      );
    end

    ssn_fft_bf #(
        .STAGE(s),
        .W_IN (WI)
    ) u_bf (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .n1024_i(n1024_i),
        .l2_i   (l2_i),
        .scale_i(scale_i[s]),
        .x_tag_i(in_tag),
        .x_re_i (in_re),
        .x_im_i (in_im),
        .y_tag_o(bf_tag),
        .y_re_o (bf_re),
        .y_im_o (bf_im)
    );

    // Twiddles after every odd butterfly but the last
    if (((s % 2) == 1) && (s < STAGES - 1)) begin : g_twiddle
      ssn_fft_cmul #(
          .STAGE(s),
          .W_IN (WO),
          .W_OUT(WS)
      ) u_cmul (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .n1024_i(n1024_i),
          .l2_i   (l2_i),
          .x_tag_i(bf_tag),
          .x_re_i (bf_re),
          .x_im_i (bf_im),
          .y_tag_o(out_tag),
          .y_re_o (out_re),
          .y_im_o (out_im)
      );
    end else begin : g_direct
      assign out_tag = bf_tag;
      assign out_re  = bf_re;
      assign out_im  = bf_im;
    end
  end

  assign y_tag_o = g_stage[STAGES-1].out_tag;
  assign y_re_o  = g_stage[STAGES-1].out_re;
  assign y_im_o  = g_stage[STAGES-1].out_im;

endmodule
