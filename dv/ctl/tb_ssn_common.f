-F ../../rtl/common/common.f
-F ../../rtl/common/common_chk.f
tb_ssn_ctl_pkg.sv
tb_ssn_common.sv
