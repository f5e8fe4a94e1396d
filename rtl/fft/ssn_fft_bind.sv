// Checker binding of the FFT unit
bind ssn_fft ssn_fft_chk #(
    .NANT(NANT)
) u_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .ingress_fft_valid_i     (ingress_fft_valid_i),
    .ingress_fft_ready_o     (ingress_fft_ready_o),
    .ingress_fft_beat_i      (ingress_fft_beat_i),
    .fft_pilot_valid_o       (fft_pilot_valid_o),
    .fft_pilot_ready_i       (fft_pilot_ready_i),
    .fft_pilot_beat_o        (fft_pilot_beat_o),
    .eq_fft_ring_rd_en_i     (eq_fft_ring_rd_en_i),
    .eq_fft_ring_rd_slot_i   (eq_fft_ring_rd_slot_i),
    .eq_fft_ring_free_valid_i(eq_fft_ring_free_valid_i),
    .eq_fft_ring_free_slot_i (eq_fft_ring_free_slot_i),
    .pipe_take_valid         (pipe_take_valid),
    .pipe_take_slot          (pipe_take_slot),
    .pipe_self_release       (pipe_self_release),
    .pipe_release_valid      (pipe_release_valid),
    .pipe_release_slot       (pipe_release_slot),
    .pipe_ring_we            (pipe_ring_we),
    .pipe_ring_slot          (pipe_ring_slot)
);

bind ssn_fft ssn_fft_ring_sva #(
    .P(P)
) u_fft_ring_sva (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .pipe_take_valid         (pipe_take_valid),
    .pipe_take_slot          (pipe_take_slot),
    .pipe_self_release       (pipe_self_release),
    .pipe_handover_valid     (pipe_handover_valid),
    .pipe_release_valid      (pipe_release_valid),
    .pipe_release_slot       (pipe_release_slot),
    .pipe_busy               (pipe_busy),
    .pipe_read_en            (pipe_read_en),
    .pipe_ring_slot          (pipe_ring_slot),
    .eq_fft_ring_free_valid_i(eq_fft_ring_free_valid_i),
    .eq_fft_ring_free_slot_i (eq_fft_ring_free_slot_i)
);

bind ssn_fft_pipe ssn_fft_pipe_chk u_pipe_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .n1024        (n1024),
    .l2_q         (l2_q),
    .chain_tag    (chain_tag),
    .core_tag     (core_tag),
    .restart      (restart),
    .pend_q       (pend_q),
    .fire         (fire),
    .fire_last    (fire_last),
    .read_active_q(read_active_q),
    .read_pend_q  (read_pend_q),
    .sym_due_q    (sym_due_q),
    .bin_push     (bin_push),
    .evt_in_ready (evt_in_ready),
    .hdr_take     (hdr_take),
    .trl_take     (trl_take),
    .killed_q     (killed_q),
    .empty_bin    (empty_bin),
    .empty_n1_q   (empty_n1_q),
    .empty_n2_q   (empty_n2_q),
    .empty_n3_q   (empty_n3_q)
);
