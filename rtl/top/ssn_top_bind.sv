// Binds the checker into ssn_top
bind ssn_top ssn_top_chk #(
    .NANT(NANT)
) u_top_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .s_axis_ant_tvalid_i(s_axis_ant_tvalid_i),
    .s_axis_ant_tready_o(s_axis_ant_tready_o),
    .ctl_count_i        (u_ctl.u_track.ingress_ctl_time_i.count)
);
