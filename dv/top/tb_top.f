-F ../../rtl/ssn.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/ssn_chk.f
ssn_top_tb_if.sv
ssn_top_tb_pkg.sv
ssn_top_tb_lat.sv
ssn_top_tb_evm.sv
ssn_top_tb_take.sv
ssn_top_tb_load.sv
ssn_top_tb_chk.sv
ssn_top_tb_pin_bind.sv
ssn_top_tb_bind.sv
ctl/ssn_top_ctl_pkg.sv
ctl/ssn_top_ctl_probe.sv
ctl/ssn_top_ctl_chain.sv
ctl/ssn_top_ctl_bind.sv
tb_top.sv
