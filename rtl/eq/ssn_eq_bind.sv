// Equalizer checker binding. The chest side is checked behind the input
// slice, whose port handshake the common checker covers.
bind ssn_eq ssn_eq_chk #(
    .NANT(NANT)
) u_ssn_eq_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .chest_eq_valid_i        (in_valid),
    .chest_eq_ready_o        (in_ready),
    .chest_eq_beat_i         (in_beat),
    .eq_fft_ring_rd_en_o     (eq_fft_ring_rd_en_o),
    .eq_fft_ring_rd_slot_o   (eq_fft_ring_rd_slot_o),
    .eq_fft_ring_rd_pair_o   (eq_fft_ring_rd_pair_o),
    .eq_fft_ring_free_valid_o(eq_fft_ring_free_valid_o),
    .eq_fft_ring_free_slot_o (eq_fft_ring_free_slot_o),
    .eq_demap_valid_o        (eq_demap_valid_o),
    .eq_demap_ready_i        (eq_demap_ready_i),
    .eq_demap_beat_o         (eq_demap_beat_o),
    .skid_push               (skid_push),
    .skid_ready              (skid_ready),
    .accept_context          (accept_context),
    .context_ready           (context_ready),
    .result_valid            (result_valid),
    .result_ready            (result_ready)
);
