// Binds the channel estimator's checker. The pilot side is checked behind the
// input slice, whose port handshake the common checker covers.
bind ssn_chest ssn_chest_chk u_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .pilot_chest_valid_i      (in_valid),
    .pilot_chest_ready_o      (in_ready),
    .pilot_chest_beat_i       (in_beat),
    .chest_eq_valid_o         (chest_eq_valid_o),
    .chest_eq_ready_i         (chest_eq_ready_i),
    .chest_eq_beat_o          (chest_eq_beat_o),
    .chest_ctl_release_valid_o(chest_ctl_release_valid_o),
    .chest_ctl_release_bank_o (chest_ctl_release_bank_o),
    .ctl_chest_coef_we_i      (ctl_chest_coef_we_i),
    .ctl_chest_coef_bank_i    (ctl_chest_coef_bank_i),
    .busy_i                   (busy_q),
    .bound_i                  (burst_q.bound),
    .bank_i                   (burst_q.bank),
    .pass_end_i               (out_fire && out_pass_end),
    .trl_end_i                (out_fire && out_trl),
    .coef_read_i              (time_re || freq_re),
    .hist_write_i             (hist_we_q),
    .hist_write_addr_i        (hist_addr_q),
    .hist_read_i              (issue_grid && en),
    .hist_read_addr_i         (grid_next_q)
);
