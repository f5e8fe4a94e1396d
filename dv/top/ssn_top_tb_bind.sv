// Testbench monitors inside ssn_top and its decoder
bind ssn_top ssn_top_tb_lat #(
    .NANT(NANT)
) u_tb_lat (
    .clk_i              (clk_i),
    .s_axis_ant_tvalid_i(s_axis_ant_tvalid_i),
    .demap_deint_valid  (demap_deint_valid),
    .demap_deint_ready  (demap_deint_ready),
    .demap_deint_beat   (demap_deint_beat),
    .out_ctl_valid      (out_ctl_valid),
    .out_ctl_burst      (out_ctl_burst),
    .irq_o              (irq_o)
);

bind ssn_top ssn_top_tb_evm u_tb_evm (
    .clk_i         (clk_i),
    .eq_demap_valid(eq_demap_valid),
    .eq_demap_ready(eq_demap_ready),
    .eq_demap_beat (eq_demap_beat),
    .ctl_kill      (ctl_kill)
);

bind ssn_ldpc ssn_top_tb_take #(
    .LANES(LANES)
) u_tb_take (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .deint_ldpc_valid_i(deint_ldpc_valid_i),
    .deint_ldpc_ready_o(deint_ldpc_ready_o),
    .deint_ldpc_beat_i (deint_ldpc_beat_i),
    .ctl_kill_i        (ctl_kill_i),
    .ctl_drop_i        (ctl_drop_i)
);

bind ssn_ldpc_soft ssn_top_tb_load u_tb_load (
    .clk_i    (clk_i),
    .start_i  (start_i),
    .cw_base_i(cw_base_i),
    .done_i   (done_i),
    .kill_i   (kill_i),
    .drop_i   (drop_i)
);
