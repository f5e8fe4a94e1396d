// Deinterleaver checker binding
bind ssn_deint ssn_deint_chk u_ssn_deint_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .demap_deint_valid_i    (demap_deint_valid_i),
    .demap_deint_ready_o    (demap_deint_ready_o),
    .demap_deint_beat_i     (demap_deint_beat_i),
    .deint_ldpc_valid_o     (deint_ldpc_valid_o),
    .deint_ldpc_ready_i     (deint_ldpc_ready_i),
    .deint_ldpc_beat_o      (deint_ldpc_beat_o),
    .ldpc_deint_rd_valid_i  (ldpc_deint_rd_valid_i),
    .ldpc_deint_rd_ready_o  (ldpc_deint_rd_ready_o),
    .ldpc_deint_rd_col_i    (ldpc_deint_rd_col_i),
    .ldpc_deint_free_valid_i(ldpc_deint_free_valid_i),
    .ldpc_deint_free_cols_i (ldpc_deint_free_cols_i),
    .pool_write_valid       (pool_write_valid),
    .pool_write_col         (pool_write_col),
    .claim                  (claim),
    .head_q                 (head_q),
    .stored_q               (stored_q)
);
