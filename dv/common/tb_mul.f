-F ../../rtl/common/common.f
-F ../../rtl/common/common_chk.f
tb_mul_case.sv
tb_mul.sv
