[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top ssn_ctl_kill_formal ssn_pkg.sv ssn_ram_1r1w.sv ssn_mul.sv ssn_ctl_pkg.sv ssn_ctl_check.sv ssn_ctl_queue.sv ssn_ctl_burst.sv ssn_ctl_track.sv ssn_ctl_kill_formal.sv
prep -top ssn_ctl_kill_formal
flatten
cutpoint w:u_dut.u_check.ok_s3_q
memory_map
opt_clean

[files]
../../rtl/common/ssn_pkg.sv
../../rtl/common/ssn_ram_1r1w.sv
../../rtl/common/ssn_mul.sv
../../rtl/ctl/ssn_ctl_pkg.sv
../../rtl/ctl/ssn_ctl_check.sv
../../rtl/ctl/ssn_ctl_queue.sv
../../rtl/ctl/ssn_ctl_burst.sv
../../rtl/ctl/ssn_ctl_track.sv
ssn_ctl_kill_formal.sv
