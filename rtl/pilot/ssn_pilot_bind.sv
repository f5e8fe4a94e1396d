// Binds the pilot estimator's checker
bind ssn_pilot ssn_pilot_chk u_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .fft_pilot_valid_i  (fft_pilot_valid_i),
    .fft_pilot_ready_o  (fft_pilot_ready_o),
    .fft_pilot_beat_i   (fft_pilot_beat_i),
    .pilot_chest_valid_o(pilot_chest_valid_o),
    .pilot_chest_ready_i(pilot_chest_ready_i),
    .pilot_chest_beat_o (pilot_chest_beat_o),
    .sym_in_i           (in_fire && fft_pilot_beat_i.kind == BEAT_SYM && !fft_pilot_beat_i.pre),
    .sym_out_i          (pipe_in_valid && pipe_in_ready && pipe_in_beat.kind == BEAT_SYM),
    .hdr_in_i           (in_hdr),
    .trl_in_i           (in_trl)
);
