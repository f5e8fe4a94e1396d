// Demapper checker binding
bind ssn_demap ssn_demap_chk #(
    .LLR_W(LLR_W)
) u_ssn_demap_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .eq_demap_valid_i   (eq_demap_valid_i),
    .eq_demap_ready_o   (eq_demap_ready_o),
    .eq_demap_beat_i    (eq_demap_beat_i),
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
