-F ../../rtl/common/common.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/common/common_chk.f
-F ../../rtl/deint/deint.f
-F ../../rtl/deint/deint_chk.f
ssn_deint_tb.sv
ssn_deint_tb_l96.sv
