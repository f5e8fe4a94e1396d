// Testbench monitors inside ssn_top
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
