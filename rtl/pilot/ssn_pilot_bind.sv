// Binds the pilot estimator's checker
bind ssn_pilot ssn_pilot_chk #(
    .NANT(NANT)
) u_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .fft_pilot_valid_i  (fft_pilot_valid_i),
    .fft_pilot_ready_o  (fft_pilot_ready_o),
    .fft_pilot_beat_i   (fft_pilot_beat_i),
    .pilot_chest_valid_o(pilot_chest_valid_o),
    .pilot_chest_ready_i(pilot_chest_ready_i),
    .pilot_chest_beat_o (pilot_chest_beat_o),
    .sym_in_i           (in_fire && in_beat.kind == BEAT_SYM && !in_beat.pre),
    .sym_out_i          (pipe_in_valid && pipe_in_ready && pipe_in_beat.kind == BEAT_SYM),
    .hdr_in_i           (in_hdr),
    .trl_in_i           (in_trl),
    .pre_pick_i         (pre1_valid_q),
    .pre_pick_ant_i     (pre1_ant_q),
    .ref_pick_i         (d2_valid_q),
    .ref_pick_ant_i     (d2_ant_q),
    .slice_valid_i      (in_valid),
    .slice_ready_i      (in_ready),
    .slice_beat_i       (in_beat)
);
