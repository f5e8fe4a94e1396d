-F ../../../rtl/ssn.f
-F ../../../rtl/common/macros/macros.f
-F ../../../rtl/ssn_chk.f
tb_soft_limits.sv
