// Output unit checker binding
bind ssn_out ssn_out_chk u_ssn_out_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ldpc_out_valid_i(ldpc_out_valid_i),
    .ldpc_out_ready_o(ldpc_out_ready_o),
    .ldpc_out_beat_i (ldpc_out_beat_i),
    .m_axis_tvalid_o (m_axis_tvalid_o),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (m_axis_tdata_o),
    .m_axis_tkeep_o  (m_axis_tkeep_o),
    .m_axis_tlast_o  (m_axis_tlast_o),
    .m_axis_tuser_o  (m_axis_tuser_o),
    .out_ctl_valid_o (out_ctl_valid_o),
    .stage_valid_q   (stage_valid_q),
    .stage_third_q   (stage_third_q),
    .write_en        (write_en)
);
