// Radix-2 decimation-in-frequency butterfly with a feedback delay line. During
// the first half of every block of 2*D samples (D per lane, doubled when two
// antennas are interleaved) the input is stored and the stored differences of
// the previous block are sent on; during the second half the sum goes out and
// the difference is stored. The butterfly moves only on its own input valid,
// so the delay line and the counter have a local enable. Long delays live in
// two single-port banks that take turns (bank = address bit 1, read two
// samples ahead); short ones in a flop ring written one word per sample.
module ssn_fft_bf
  import ssn_fft_pkg::*;
#(
    parameter int unsigned STAGE = 0,
    parameter int unsigned W_IN = 16,
    localparam int unsigned W_OUT = W_IN + 1,
    localparam int unsigned DELAY = stage_delay(STAGE),
    localparam int unsigned DEPTH = DELAY * LANES,
    localparam int unsigned USE_RAM = (DELAY >= RAM_MIN_DELAY) ? 1 : 0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    n1024_i,
    input  logic                    l2_i,
    input  logic                    scale_i,
    input  fft_tag_t                x_tag_i,
    input  logic signed [ W_IN-1:0] x_re_i,
    input  logic signed [ W_IN-1:0] x_im_i,
    output fft_tag_t                y_tag_o,
    output logic signed [W_OUT-1:0] y_re_o,
    output logic signed [W_OUT-1:0] y_im_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PHASE_BIT = $clog2(DELAY);

  logic advance;
  logic [OUT_POS_W-1:0] pos_q;
  logic [OUT_POS_W-1:0] pos;
  logic [OUT_POS_W-1:0] init_pos;
  logic phase;
  logic [ADDR_W-1:0] mask;
  logic signed [W_OUT-1:0] d_re;
  logic signed [W_OUT-1:0] d_im;
  logic signed [W_OUT-1:0] w_re;
  logic signed [W_OUT-1:0] w_im;
  logic signed [W_OUT:0] sum_re;
  logic signed [W_OUT:0] sum_im;

  assign advance = x_tag_i.valid;

  // Position of the sample at the input
  assign init_pos = unit_init(int'(bf_delay_before(STAGE)), n1024_i, l2_i);
  assign pos = x_tag_i.first ? init_pos : pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
    end else if (advance) begin
      pos_q <= pos + 1'b1;
    end
  end

  assign phase  = l2_i ? pos[PHASE_BIT+1] : pos[PHASE_BIT];
  assign mask   = l2_i ? ADDR_W'(DEPTH - 1) : ADDR_W'(DELAY - 1);

  // Store the input, or the difference
  assign w_re   = phase ? d_re - W_OUT'(x_re_i) : W_OUT'(x_re_i);
  assign w_im   = phase ? d_im - W_OUT'(x_im_i) : W_OUT'(x_im_i);

  // Output with optional halving; the scale bit is the rounding carry
  assign sum_re = (W_OUT + 1)'(d_re) + (phase ? (W_OUT + 1)'(x_re_i) : '0) + (W_OUT + 1)'(scale_i);
  assign sum_im = (W_OUT + 1)'(d_im) + (phase ? (W_OUT + 1)'(x_im_i) : '0) + (W_OUT + 1)'(scale_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_tag_o <= '0;
    end else begin
      y_tag_o <= x_tag_i;
    end
  end

  always_ff @(posedge clk_i) begin
    y_re_o <= scale_i ? sum_re[W_OUT:1] : sum_re[W_OUT-1:0];
    y_im_o <= scale_i ? sum_im[W_OUT:1] : sum_im[W_OUT-1:0];
  end

  if (USE_RAM != 0) begin : g_ram
    localparam int unsigned BANK_DEPTH = DEPTH / 2;

    logic [ADDR_W-1:0] write_addr;
    logic [ADDR_W-1:0] read_addr;
    logic read_bank_q;
    logic [2*W_OUT-1:0] bank_rdata[2];
    logic [2*W_OUT-1:0] delayed_q;

    assign write_addr = ADDR_W'(pos) & mask;
    assign read_addr  = ADDR_W'(pos + 2'd2) & mask;

    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic bank_write;
      logic bank_read;
      logic [ADDR_W-2:0] bank_index;

      assign bank_write = advance && (write_addr[1] == 1'(b));
      assign bank_read = advance && (read_addr[1] == 1'(b));
      assign bank_index = bank_write ? {write_addr[ADDR_W-1:2], write_addr[0]}
                                     : {read_addr[ADDR_W-1:2], read_addr[0]};

      ssn_ram_1p #(
          .WIDTH(2 * W_OUT),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk_i  (clk_i),
          .en_i   (bank_write || bank_read),
          .we_i   (bank_write),
          .addr_i (bank_index),
          .wdata_i({w_im, w_re}),
          .rdata_o(bank_rdata[b])
      );
    end

    // The bank's read data is held until its next access, which may come
    // with the next sample, so it is taken with that sample
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q <= 1'b0;
      end else if (advance) begin
        read_bank_q <= read_addr[1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance) begin
        delayed_q <= bank_rdata[read_bank_q];
      end
    end

    assign d_re = delayed_q[W_OUT-1:0];
    assign d_im = delayed_q[2*W_OUT-1:W_OUT];
  end else begin : g_flops
    logic [ ADDR_W-1:0] addr;
    logic [2*W_OUT-1:0] line_q[DEPTH];

    // Read before write at the same word, so the word holds the sample of
    // one delay ago
    assign addr = ADDR_W'(pos) & mask;

    for (genvar i = 0; i < DEPTH; i++) begin : g_word
      always_ff @(posedge clk_i) begin
        if (advance && (addr == ADDR_W'(i))) begin
          line_q[i] <= {w_im, w_re};
        end
      end
    end

    assign d_re = line_q[addr][W_OUT-1:0];
    assign d_im = line_q[addr][2*W_OUT-1:W_OUT];
  end

endmodule
