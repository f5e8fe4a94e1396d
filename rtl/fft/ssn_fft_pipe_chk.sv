// Bound checker of one FFT pipeline: the chain's sample count and the
// reservations that let the chain run without a stall
module ssn_fft_pipe_chk
  import ssn_pkg::*;
  import ssn_fft_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     n1024,
    input logic     l2_q,
    input fft_tag_t chain_tag,
    input fft_tag_t core_tag,
    input logic     restart,
    input logic     pend_q,
    input logic     fire,
    input logic     fire_last,
    input logic     read_active_q,
    input logic     read_pend_q,
    input logic     sym_due_q,
    input logic     bin_push,
    input logic     evt_in_ready,
    input logic     hdr_take,
    input logic     trl_take,
    input logic     killed_q,
    input logic     empty_bin,
    input logic     empty_n1_q,
    input logic     empty_n2_q,
    input logic     empty_n3_q
);

  // Input register, ten butterflies, five rotations and four multipliers
  localparam int unsigned CHAIN_REGS = 1 + STAGES + STAGES / 2 + CMUL_LAT * (STAGES / 2 - 1);
  localparam int unsigned COUNT_W = POS_W + 2;

  logic [COUNT_W-1:0] in_flight_q;
  logic [COUNT_W-1:0] frame_in_q;
  logic [COUNT_W-1:0] frame_out_q;
  logic [COUNT_W-1:0] frame_samples;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      frame_in_q  <= '0;
      frame_out_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + COUNT_W'(chain_tag.valid) - COUNT_W'(core_tag.valid);
      if (chain_tag.first) begin
        frame_in_q <= COUNT_W'(1);
      end else if (chain_tag.valid) begin
        frame_in_q <= frame_in_q + 1'b1;
      end
      if (core_tag.first) begin
        frame_out_q <= COUNT_W'(1);
      end else if (core_tag.valid) begin
        frame_out_q <= frame_out_q + 1'b1;
      end
    end
  end

  // A frame's samples and the zeros that flush it
  assign frame_samples = COUNT_W'(n1024 ? 2 * NFFT_MAX - 1 : NFFT_MAX - 1) << l2_q;

  // Tags
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_tag.first |-> chain_tag.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_tag.first == restart);
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_tag.first |-> core_tag.valid);

  // No sample is lost or made up in the chain
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_tag.valid |-> in_flight_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q <= COUNT_W'(CHAIN_REGS));

  // A frame starts in an empty chain, and its last bin leaves it empty after
  // exactly the frame's samples and flush
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart |-> in_flight_q == '0 && !pend_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && fire_last |-> in_flight_q == '0 && frame_in_q == frame_samples &&
      frame_out_q == frame_samples);

  // The chain and the read-back never overlap, so the chain needs no room in
  // the event queue; a read-back bin always finds the entry reserved for it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_tag.valid |-> !read_active_q && !read_pend_q && !sym_due_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) bin_push |-> evt_in_ready);

  // The preamble noise sum is not cleared under a term in flight, and a burst
  // that was not killed has it complete when the trailer takes it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hdr_take |-> !empty_bin && !empty_n1_q && !empty_n2_q && !empty_n3_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trl_take && !killed_q |-> !empty_bin && !empty_n1_q && !empty_n2_q && !empty_n3_q);

endmodule
