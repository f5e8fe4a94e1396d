// Binds the checker into every ssn_ingress
bind ssn_ingress ssn_ingress_chk #(
    .NANT(NANT)
) u_ssn_ingress_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .s_axis_ant_tready_o(s_axis_ant_tready_o),
    .sync_ingress_valid_i(sync_ingress_valid_i),
    .sync_ingress_ready_o(sync_ingress_ready_o),
    .sync_ingress_burst_i(sync_ingress_burst_i),
    .ingress_fft_valid_o(ingress_fft_valid_o),
    .ingress_fft_ready_i(ingress_fft_ready_i),
    .ingress_fft_beat_o(ingress_fft_beat_o),
    .hist_written_q(hist_written_q),
    .feeder_rd_valid(feeder_rd_valid),
    .feeder_rd_time(feeder_rd_time),
    .burst_valid(burst_valid),
    .feeder_ready(feeder_ready),
    .burst(burst),
    .burst_take(burst_take),
    .feeder_overrun(feeder_overrun),
    .feeder_overrun_seq(feeder_overrun_seq),
    .ingress_ctl_overrun_o(ingress_ctl_overrun_o),
    .ingress_ctl_overrun_seq_o(ingress_ctl_overrun_seq_o)
);
