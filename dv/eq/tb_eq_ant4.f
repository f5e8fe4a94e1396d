-F ../../rtl/common/common.f
-F ../../rtl/common/common_chk.f
-F ../../rtl/eq/eq.f
-F ../../rtl/eq/eq_chk.f
ssn_eq_tb.sv
ssn_eq_tb_ant4.sv
