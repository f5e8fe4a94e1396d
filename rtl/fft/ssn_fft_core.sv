// Radix-2^2 single-path delay-feedback FFT datapath: ten butterflies, a -j
// rotation ahead of every odd one and a twiddle multiply after it. Every
// register moves only on adv_i, so the whole chain stalls as one. At 512
// points the first butterfly is bypassed. A restart sets every unit's
// position counter to where the first sample of a new frame puts it.
module ssn_fft_core
  import ssn_fft_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     adv_i,
    input  logic                     restart_i,
    input  logic                     n1024_i,
    input  logic                     l2_i,
    input  logic        [STAGES-1:0] scale_i,
    input  logic signed [  IN_W-1:0] x_re_i,
    input  logic signed [  IN_W-1:0] x_im_i,
    output logic signed [ OUT_W-1:0] y_re_o,
    output logic signed [ OUT_W-1:0] y_im_o
);

  logic signed [IN_W-1:0] in_re_q;
  logic signed [IN_W-1:0] in_im_q;

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      in_re_q <= x_re_i;
      in_im_q <= x_im_i;
    end
  end

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int unsigned WI = bf_in_w(s);
    localparam int unsigned WO = bf_out_w(s);
    localparam int unsigned WS = (s == STAGES - 1) ? OUT_W : bf_in_w(s + 1);

    logic signed [WI-1:0] in_re;
    logic signed [WI-1:0] in_im;
    logic signed [WO-1:0] bf_re;
    logic signed [WO-1:0] bf_im;
    logic signed [WS-1:0] out_re;
    logic signed [WS-1:0] out_im;

    // Butterfly input
    if (s == 0) begin : g_first
      assign in_re = in_re_q;
      assign in_im = in_im_q;
    end else if ((s % 2) == 0) begin : g_even
      assign in_re = g_stage[s-1].out_re;
      assign in_im = g_stage[s-1].out_im;
    end else begin : g_odd
      logic signed [WI-1:0] rot_re;
      logic signed [WI-1:0] rot_im;

      if (s == 1) begin : g_bypass
        assign rot_re = n1024_i ? g_stage[0].out_re : WI'(in_re_q);
        assign rot_im = n1024_i ? g_stage[0].out_im : WI'(in_im_q);
      end else begin : g_chain
        assign rot_re = g_stage[s-1].out_re;
        assign rot_im = g_stage[s-1].out_im;
      end

      ssn_fft_rot #(
          .STAGE(s),
          .W    (WI)
      ) u_rot (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .adv_i    (adv_i),
          .restart_i(restart_i),
          .n1024_i  (n1024_i),
          .l2_i     (l2_i),
          .x_re_i   (rot_re),
          .x_im_i   (rot_im),
          .y_re_o   (in_re),
          .y_im_o   (in_im)
      );
    end

    ssn_fft_bf #(
        .STAGE(s),
        .W_IN (WI)
    ) u_bf (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .adv_i    (adv_i),
        .restart_i(restart_i),
        .n1024_i  (n1024_i),
        .l2_i     (l2_i),
        .scale_i  (scale_i[s]),
        .x_re_i   (in_re),
        .x_im_i   (in_im),
        .y_re_o   (bf_re),
        .y_im_o   (bf_im)
    );

    // Twiddles after every odd butterfly but the last
    if (((s % 2) == 1) && (s < STAGES - 1)) begin : g_twiddle
      ssn_fft_cmul #(
          .STAGE(s),
          .W_IN (WO),
          .W_OUT(WS)
      ) u_cmul (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .adv_i    (adv_i),
          .restart_i(restart_i),
          .n1024_i  (n1024_i),
          .l2_i     (l2_i),
          .x_re_i   (bf_re),
          .x_im_i   (bf_im),
          .y_re_o   (out_re),
          .y_im_o   (out_im)
      );
    end else begin : g_direct
      assign out_re = bf_re;
      assign out_im = bf_im;
    end
  end

  assign y_re_o = g_stage[STAGES-1].out_re;
  assign y_im_o = g_stage[STAGES-1].out_im;

endmodule
