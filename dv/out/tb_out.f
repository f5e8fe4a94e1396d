-F ../../rtl/common/common.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/common/common_chk.f
-F ../../rtl/out/out.f
-F ../../rtl/out/out_chk.f
ssn_out_tb.sv
ssn_out_tb_l96.sv
