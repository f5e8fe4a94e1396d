// Checker binding for the decoder. The group side is checked behind the
// input slice, whose port handshake the common checker covers.
bind ssn_ldpc ssn_ldpc_chk #(
    .LANES(LANES)
) u_ldpc_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .deint_ldpc_valid_i     (in_valid),
    .deint_ldpc_ready_o     (in_ready),
    .deint_ldpc_beat_i      (in_beat),
    .ldpc_deint_rd_valid_o  (ldpc_deint_rd_valid_o),
    .ldpc_deint_rd_ready_i  (ldpc_deint_rd_ready_i),
    .ldpc_deint_rd_col_o    (ldpc_deint_rd_col_o),
    .ldpc_deint_free_valid_o(ldpc_deint_free_valid_o),
    .ldpc_deint_free_cols_o (ldpc_deint_free_cols_o),
    .ldpc_out_valid_o       (ldpc_out_valid_o),
    .ldpc_out_ready_i       (ldpc_out_ready_i),
    .ldpc_out_beat_o        (ldpc_out_beat_o),
    .ldpc_out_bits_o        (ldpc_out_bits_o),
    .ctl_kill_i             (kill_q),
    .decoding_i             (state_q == ST_DECODE),
    .core_start_i           (core_start),
    .app_re_i               (app_re),
    .app_raddr_i            (app_raddr),
    .app_we_i               (app_we),
    .app_waddr_i            (app_waddr),
    .wr1_valid_i            (u_core.wr1_valid_q),
    .wr1_pos_i              (u_core.wr1_pos_q[0]),
    .wr1_stored_pos_i       (u_core.qram_rdata.side.pos)
);
