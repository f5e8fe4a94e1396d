// Output side of a pipeline: saturates each bin to 16 bits, turns its
// position into the lane and the FFT index (bit reversed) and then into the
// used-carrier number. A bin of the frame is presented for exactly one cycle
// (fire_o), two cycles after it left the chain.
module ssn_fft_out
  import ssn_pkg::*;
  import ssn_fft_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        n1024_i,
    input  logic                        l2_i,
    input  fft_tag_t                    y_tag_i,
    input  logic signed [    OUT_W-1:0] y_re_i,
    input  logic signed [    OUT_W-1:0] y_im_i,
    output logic                        fire_o,
    output logic                        last_o,
    output logic                        lane_o,
    output logic                        used_o,
    output logic        [CARRIER_W-1:0] carrier_o,
    output ssn_iq_t                     iq_o,
    output logic                        sat_o
);

  localparam int unsigned INDEX_W = LOG2_NFFT_MAX;
  localparam logic signed [OUT_W-1:0] IQ_MAX = OUT_W'((1 << (IQ_W - 1)) - 1);
  localparam logic signed [OUT_W-1:0] IQ_MIN = -OUT_W'(1 << (IQ_W - 1));

  logic [OUT_POS_W-1:0] pos_q;
  logic [OUT_POS_W-1:0] pos;
  logic [OUT_POS_W-1:0] init_pos;
  logic [OUT_POS_W-1:0] frame_last;
  logic real_pos;
  logic [OUT_POS_W-1:0] lane_pos;
  logic [INDEX_W-1:0] index;

  assign init_pos = unit_init(int'(OUT_DELAY), n1024_i, l2_i);
  assign pos = y_tag_i.first ? init_pos : pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
    end else if (y_tag_i.valid) begin
      pos_q <= pos + 1'b1;
    end
  end

  // Position of the bin at the last butterfly's output
  assign frame_last = n1024_i ? (l2_i ? OUT_POS_W'(2 * NFFT_MAX - 1) : OUT_POS_W'(NFFT_MAX - 1))
                              : (l2_i ? OUT_POS_W'(NFFT_MAX - 1) : OUT_POS_W'(NFFT_MAX / 2 - 1));
  assign real_pos = y_tag_i.valid && !pos[OUT_POS_W-1] && (pos <= frame_last);
  assign lane_pos = l2_i ? (pos >> 1) : pos;

  always_comb begin
    index = '0;
    for (int unsigned b = 0; b < INDEX_W; b++) begin
      if (n1024_i) begin
        index[b] = lane_pos[INDEX_W-1-b];
      end else if (b < INDEX_W - 1) begin
        index[b] = lane_pos[INDEX_W-2-b];
      end
    end
  end

  function automatic logic signed [IQ_W-1:0] clip(logic signed [OUT_W-1:0] value);
    if (value > IQ_MAX) return IQ_W'(IQ_MAX);
    if (value < IQ_MIN) return IQ_W'(IQ_MIN);
    return IQ_W'(value);
  endfunction

  // Stage 1: saturation and FFT index
  logic o1_real_q;
  logic o1_last_q;
  logic o1_lane_q;
  logic [INDEX_W-1:0] o1_index_q;
  ssn_iq_t o1_iq_q;
  logic o1_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o1_real_q <= 1'b0;
      o1_last_q <= 1'b0;
    end else begin
      o1_real_q <= real_pos;
      o1_last_q <= real_pos && (pos == frame_last);
    end
  end

  always_ff @(posedge clk_i) begin
    o1_lane_q  <= l2_i && pos[0];
    o1_index_q <= index;
    o1_iq_q.i  <= clip(y_re_i);
    o1_iq_q.q  <= clip(y_im_i);
    o1_sat_q   <= (y_re_i > IQ_MAX) || (y_re_i < IQ_MIN) || (y_im_i > IQ_MAX) || (y_im_i < IQ_MIN);
  end

  // Stage 2: used carrier number, k = bin + Nu/2 below DC and bin + Nu/2 - 1 above
  logic negative;
  logic [INDEX_W:0] points;
  logic [INDEX_W:0] half_used;
  logic used;
  logic [INDEX_W:0] carrier;

  assign negative = n1024_i ? o1_index_q[INDEX_W-1] : o1_index_q[INDEX_W-2];
  assign points = n1024_i ? (INDEX_W + 1)'(NFFT_MAX) : (INDEX_W + 1)'(NFFT_MAX / 2);
  assign half_used = n1024_i ? (INDEX_W + 1)'(NUSED_MAX / 2) : (INDEX_W + 1)'(NUSED_MAX / 4);
  assign used = negative ? ((INDEX_W + 1)'(o1_index_q) >= points - half_used)
                         : ((o1_index_q != '0) && ((INDEX_W + 1)'(o1_index_q) <= half_used));
  assign carrier = negative ? (INDEX_W + 1)'(o1_index_q) + half_used - points
                            : (INDEX_W + 1)'(o1_index_q) + half_used - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_o <= 1'b0;
    end else begin
      fire_o <= o1_real_q;
    end
  end

  always_ff @(posedge clk_i) begin
    last_o <= o1_last_q;
    lane_o <= o1_lane_q;
    used_o <= used;
    carrier_o <= carrier[CARRIER_W-1:0];
    iq_o <= o1_iq_q;
    sat_o <= o1_sat_q;
  end

  logic unused;
  assign unused = carrier[INDEX_W];

endmodule
