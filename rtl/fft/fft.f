ssn_fft_pkg.sv
ssn_fft_twiddle_pkg.sv
ssn_fft_bf.sv
ssn_fft_rot.sv
ssn_fft_cmul.sv
ssn_fft_core.sv
ssn_fft_out.sv
ssn_fft_pipe.sv
ssn_fft_merge.sv
ssn_fft_ring.sv
ssn_fft.sv
