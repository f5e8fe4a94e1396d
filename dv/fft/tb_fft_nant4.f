-F tb_fft.f
tb_fft_nant4.sv
