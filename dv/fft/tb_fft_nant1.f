-F tb_fft.f
tb_fft_nant1.sv
