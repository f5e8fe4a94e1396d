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
    .sync_ctl_sched_valid_o(sync_ctl_sched_valid_o),
    .sync_ingress_valid_o(sync_ingress_valid_o),
    .sync_ingress_ready_i(sync_ingress_ready_i),
    .sync_ingress_burst_o(sync_ingress_burst_o),
    .emit(emit),
    .out_in_ready(out_in_ready),
    .detect_arm(detect_arm),
    .fine_start(fine_start)
);
