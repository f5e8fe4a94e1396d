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
    .drop_sym_i         (kill_q && in_fire && fft_pilot_beat_i.kind == BEAT_SYM),
    .idle_i             (state_q == ST_IN)
);
