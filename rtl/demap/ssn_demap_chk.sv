// Bound assertions for the demapper
module ssn_demap_chk
  import ssn_pkg::*;
#(
    parameter int unsigned LLR_W = 6
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              eq_demap_valid_i,
    input logic                              eq_demap_ready_o,
    input ssn_eqout_t                        eq_demap_beat_i,
    input logic                              demap_deint_valid_o,
    input logic                              demap_deint_ready_i,
    input ssn_llr_t                          demap_deint_beat_o,
    input logic signed [1:0][7:0][LLR_W-1:0] demap_deint_llr_o,
    input logic                              context_valid,
    input logic                              context_ready,
    input logic                              context_pop,
    input logic                              scale_done,
    input logic        [3:0]                 hold_q
);

  localparam logic signed [LLR_W-1:0] LLR_MAX = LLR_W'((1 << (LLR_W - 1)) - 1);

  logic out_fire;
  assign out_fire = demap_deint_valid_o && demap_deint_ready_i;

  // Handshakes
  a_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eq_demap_valid_i && !eq_demap_ready_o |=> eq_demap_valid_i && $stable(
      eq_demap_beat_i
  ));
  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      demap_deint_valid_o && !demap_deint_ready_i |=> demap_deint_valid_o
          && $stable(
      demap_deint_beat_o
  ) && $stable(
      demap_deint_llr_o
  ));
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !eq_demap_ready_o && !demap_deint_valid_o);

  // Burst contexts
  a_context_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eq_demap_valid_i && eq_demap_ready_o && eq_demap_beat_i.kind != BEAT_DATA |-> context_ready);
  a_context_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) context_pop |-> context_valid);

  // The burst scale is ready before the first data beat is taken
  a_scale_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scale_done |-> hold_q != '0);

  // LLR range and zero lanes
  for (genvar l = 0; l < 2; l++) begin : g_lane
    for (genvar i = 0; i < 8; i++) begin : g_bit
      a_llr_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni) demap_deint_valid_o |-> $signed(
          demap_deint_llr_o[l][i]
      ) >= -LLR_MAX);
      a_llr_qm :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          demap_deint_valid_o && (demap_deint_beat_o.kind != BEAT_DATA
          || i >= 2 * (int'(demap_deint_beat_o.burst.desc.qam) + 1)
          || l >= int'(demap_deint_beat_o.count)) |-> demap_deint_llr_o[l][i] == '0);
    end
  end

  // Beat order
  logic in_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst_q <= 1'b0;
    end else if (out_fire && demap_deint_beat_o.kind == BEAT_HDR) begin
      in_burst_q <= 1'b1;
    end else if (out_fire && demap_deint_beat_o.kind == BEAT_TRL) begin
      in_burst_q <= 1'b0;
    end
  end

  a_out_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && demap_deint_beat_o.kind == BEAT_HDR |-> !in_burst_q);
  a_out_body :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && demap_deint_beat_o.kind != BEAT_HDR |-> in_burst_q
          && demap_deint_beat_o.kind != BEAT_SYM);
  a_out_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && demap_deint_beat_o.kind == BEAT_DATA
      |-> demap_deint_beat_o.count inside {2'd1, 2'd2});

endmodule
