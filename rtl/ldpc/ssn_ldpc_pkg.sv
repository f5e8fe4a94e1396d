// Decoder arithmetic per channel LLR width
package ssn_ldpc_pkg;

  // Width at which one LSB is 0.5 nat
  localparam int unsigned DEC_W_MIN = 6;

  // Narrower LLRs are shifted up on entry so that the offset stays 0.5 nat
  function automatic int unsigned dec_width(int unsigned llr_w);
    return (llr_w < DEC_W_MIN) ? DEC_W_MIN : llr_w;
  endfunction

  function automatic int unsigned dec_shift(int unsigned llr_w);
    return dec_width(llr_w) - llr_w;
  endfunction

  function automatic int unsigned dec_offset(int unsigned llr_w);
    return 2 ** (dec_width(llr_w) - DEC_W_MIN);
  endfunction

  function automatic int unsigned app_width(int unsigned llr_w);
    return dec_width(llr_w) + 3;
  endfunction

endpackage
