// Event probes of the control tests
bind ssn_top ssn_top_ctl_probe #(
    .NANT(NANT)
) u_tb_ctl_probe (
    .clk_i              (clk_i),
    .s_axis_ant_tvalid_i(s_axis_ant_tvalid_i),
    .s_axil_awvalid_i   (s_axil_awvalid_i),
    .s_axil_awready_o   (s_axil_awready_o),
    .s_axil_awaddr_i    (s_axil_awaddr_i),
    .s_axil_arvalid_i   (s_axil_arvalid_i),
    .s_axil_arready_o   (s_axil_arready_o),
    .demap_deint_valid  (demap_deint_valid),
    .demap_deint_ready  (demap_deint_ready),
    .demap_deint_beat   (demap_deint_beat),
    .m_axis_tvalid_o    (m_axis_tvalid_o),
    .m_axis_tready_i    (m_axis_tready_i),
    .m_axis_tuser_o     (m_axis_tuser_o)
);

bind ssn_ctl ssn_top_ctl_chain u_tb_ctl_chain (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .sync_ctl_bind_valid_i    (sync_ctl_bind_valid_i),
    .sync_ctl_bind_set_i      (sync_ctl_bind_set_i),
    .ctl_sync_bind_ok_o       (ctl_sync_bind_ok_o),
    .ctl_sync_bind_bank_o     (ctl_sync_bind_bank_o),
    .ctl_sync_valid_o         (ctl_sync_valid_o),
    .ctl_sync_ready_i         (ctl_sync_ready_i),
    .ctl_sync_burst_o         (ctl_sync_burst_o),
    .out_ctl_valid_i          (out_ctl_valid_i),
    .out_ctl_burst_i          (out_ctl_burst_i),
    .ctl_kill_o               (ctl_kill_o),
    .ingress_ctl_overrun_i    (ingress_ctl_overrun_i),
    .ingress_ctl_skew_i       (ingress_ctl_skew_i),
    .chest_ctl_release_valid_i(chest_ctl_release_valid_i),
    .chest_ctl_release_bank_i (chest_ctl_release_bank_i),
    .sync_ctl_sched_valid_i   (sync_ctl_sched_valid_i),
    .sync_ctl_sched_seq_i     (sync_ctl_sched_seq_i),
    .sync_ctl_sched_last_i    (sync_ctl_sched_last_i)
);
