// Binds the checker into every ssn_sync
bind ssn_sync ssn_sync_chk #(
    .NANT(NANT)
) u_ssn_sync_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ctl_sync_valid_i(ctl_sync_valid_i),
    .ctl_sync_ready_o(ctl_sync_ready_o),
    .ctl_sync_burst_i(ctl_sync_burst_i),
    .sync_ctl_bind_valid_o(sync_ctl_bind_valid_o),
    .ctl_sync_bind_ok_i(ctl_sync_bind_ok_i),
    .sync_ctl_sched_valid_o(sync_ctl_sched_valid_o),
    .sync_ingress_valid_o(sync_ingress_valid_o),
    .sync_ingress_ready_i(sync_ingress_ready_i),
    .sync_ingress_burst_o(sync_ingress_burst_o),
    .emit(emit),
    .out_in_ready(out_in_ready),
    .detect_arm(detect_arm),
    .fine_start(fine_start),
    .floor_valid_q(floor_valid_q)
);

// Antenna picks of the autocorrelation and the detector
bind ssn_sync_acorr ssn_sync_index_sva #(
    .NANT(NANT)
) u_op_index_sva (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .use_i  (op_valid),
    .index_i(ANT_W'(op_index))
);

bind ssn_sync_acorr ssn_sync_index_sva #(
    .NANT(NANT)
) u_sum_index_sva (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .use_i  (dl_valid_q && !dl_clear_q),
    .index_i(ANT_W'(dl_ant_q))
);

bind ssn_sync_detect ssn_sync_index_sva #(
    .NANT(NANT)
) u_comb_index_sva (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .use_i  (comb_busy_q && !sums_valid_i),
    .index_i(ANT_W'(comb_ant))
);
