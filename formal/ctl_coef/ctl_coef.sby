[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top ssn_ctl_coef_formal ssn_pkg.sv ssn_ctl_pkg.sv ssn_ctl_coef.sv ssn_ctl_coef_formal.sv
prep -top ssn_ctl_coef_formal

[files]
../../rtl/common/ssn_pkg.sv
../../rtl/ctl/ssn_ctl_pkg.sv
../../rtl/ctl/ssn_ctl_coef.sv
ssn_ctl_coef_formal.sv
