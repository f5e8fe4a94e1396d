-F ../../../rtl/common/macros/macros.f
../../../rtl/common/ssn_pkg.sv
../ssn_top_tb_if.sv
../ssn_top_tb_pkg.sv
../ctl/ssn_top_ctl_pkg.sv
../ssn_top_tb_chk.sv
../ssn_top_tb_pin_bind.sv
../tb_top.sv
