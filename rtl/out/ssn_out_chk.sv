// Bound assertions for the output unit
module ssn_out_chk
  import ssn_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             ldpc_out_valid_i,
    input logic                             ldpc_out_ready_o,
    input ssn_hard_t                        ldpc_out_beat_i,
    input logic                             m_axis_tvalid_o,
    input logic                             m_axis_tready_i,
    input logic           [AXIS_DATA_W-1:0] m_axis_tdata_o,
    input logic           [AXIS_KEEP_W-1:0] m_axis_tkeep_o,
    input logic                             m_axis_tlast_o,
    input ssn_axis_user_t                   m_axis_tuser_o,
    input logic                             out_ctl_valid_o,
    input logic                             stage_valid_q,
    input logic           [            1:0] stage_third_q,
    input logic                             write_en
);

  logic in_packet_q;
  ssn_axis_user_t packet_user_q;
  logic axis_fire;

  assign axis_fire = m_axis_tvalid_o && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q   <= 1'b0;
      packet_user_q <= '0;
    end else if (axis_fire) begin
      in_packet_q   <= !m_axis_tlast_o;
      packet_user_q <= m_axis_tuser_o;
    end
  end

  // Handshakes
  a_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ldpc_out_valid_i && !ldpc_out_ready_o |=> ldpc_out_valid_i && $stable(
      ldpc_out_beat_i
  ));
  a_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !ldpc_out_ready_o);
  a_axis_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
      m_axis_tdata_o
  ) && $stable(
      m_axis_tkeep_o
  ) && $stable(
      m_axis_tlast_o
  ) && $stable(
      m_axis_tuser_o
  ));
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axis_tvalid_o && !out_ctl_valid_o);

  // Packets
  a_keep_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tlast_o |-> m_axis_tkeep_o == '1);
  a_keep_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o |-> m_axis_tkeep_o[0] && ((m_axis_tkeep_o & (m_axis_tkeep_o + 1'b1)) == '0));
  a_abort_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && m_axis_tuser_o.aborted |-> m_axis_tlast_o);
  a_user_constant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && in_packet_q |-> m_axis_tuser_o.seq == packet_user_q.seq
          && m_axis_tuser_o.cw == packet_user_q.cw && m_axis_tuser_o.crc_ok == packet_user_q.crc_ok
          && m_axis_tuser_o.converged == packet_user_q.converged);

  // The trailer leaves after the burst's last beat
  a_trailer_after_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_ctl_valid_o |-> !in_packet_q && !m_axis_tvalid_o);

  // A word enters the CRC stage only when it has room
  a_stage_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_en |-> !stage_valid_q || (stage_third_q == 2'd2));

endmodule
