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

bind ssn_ldpc_soft ssn_ldpc_soft_chk #(
    .LANES       (LANES),
    .SOFT_ENTRIES(SOFT_ENTRIES),
    .COLS        (COLS)
) u_soft_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hdr_valid_i   (hdr_valid_i),
    .hdr_soft_i    (hdr_soft_i),
    .hdr_sbuf_i    (hdr_sbuf_i),
    .hdr_ncw_i     (hdr_ncw_i),
    .hdr_z_i       (hdr_z_i),
    .start_i       (start),
    .soft_i        (soft_i),
    .drop_i        (drop_i),
    .sbuf_i        (sbuf_i),
    .z_i           (z_i),
    .cw_base_i     (cw_base_i),
    .load_end_i    (load_end),
    .entry_i       (entry_q),
    .claim_i       (p1_valid_q && write_back_q),
    .claim_col_i   (p1_col_q),
    .bank_read_i   (bank_read),
    .read_addr_i   (read_addr),
    .bank_write_i  (bank_write),
    .write_addr_i  (write_addr),
    .write_lagged_i(write_lagged),
    .write_back_i  (write_back_q),
    .queued_i      (queued_q),
    .valid_i       (valid_q),
    .records_i     (rec_q)
);
