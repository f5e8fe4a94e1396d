-F ../../rtl/common/common.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/common/common_chk.f
-F ../../rtl/fft/fft.f
-F ../../rtl/fft/fft_chk.f
tb_fft.sv
