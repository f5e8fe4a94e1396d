-F ../../rtl/common/common.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/common/common_chk.f
tb_ssn_ctl_pkg.sv
tb_ssn_ram_1p_case.sv
tb_ssn_ram_1r1w_case.sv
tb_ssn_ram.sv
