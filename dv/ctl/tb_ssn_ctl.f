-F ../../rtl/common/common.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/ctl/ctl.f
-F ../../rtl/common/common_chk.f
-F ../../rtl/ctl/ctl_chk.f
tb_ssn_ctl_if.sv
tb_ssn_ctl_pkg.sv
tb_ssn_ctl_env.sv
tb_ssn_ctl.sv
tb_ctl_default.sv
tb_ctl_lanes96.sv
tb_ctl_depth32.sv
tb_ctl_soft0.sv
