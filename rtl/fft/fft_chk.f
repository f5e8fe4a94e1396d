ssn_fft_chk.sv
ssn_fft_pipe_chk.sv
ssn_fft_ring_sva.sv
ssn_fft_bind.sv
