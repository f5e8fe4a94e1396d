// Demapper checker binding. The equalizer side is checked behind the input
// slice, whose port handshake the common checker covers.
bind ssn_demap ssn_demap_chk #(
    .LLR_W(LLR_W)
) u_ssn_demap_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .eq_demap_valid_i   (in_valid),
    .eq_demap_ready_o   (in_ready),
    .eq_demap_beat_i    (in_beat),
    .demap_deint_valid_o(demap_deint_valid_o),
    .demap_deint_ready_i(demap_deint_ready_i),
    .demap_deint_beat_o (demap_deint_beat_o),
    .demap_deint_llr_o  (demap_deint_llr_o),
    .context_valid      (context_valid),
    .context_ready      (context_ready),
    .context_pop        (context_pop),
    .scale_done         (scale_done),
    .hold_q             (hold_q)
);
