[tasks]
bmc
cover
gap

[options]
bmc: mode bmc
bmc: depth 20
gap: mode bmc
gap: depth 20
cover: mode cover
cover: depth 24

[engines]
bmc: smtbmc yices
gap: smtbmc yices
cover: smtbmc yices

[script]
gap: read_slang -G TAKE_GAP=0 --top ssn_ctl_queues_formal ssn_pkg.sv ssn_ram_1r1w.sv ssn_mul.sv ssn_ctl_pkg.sv ssn_ctl_check.sv ssn_ctl_queue.sv ssn_ctl_burst.sv ssn_ctl_queues_formal.sv
bmc: read_slang --top ssn_ctl_queues_formal ssn_pkg.sv ssn_ram_1r1w.sv ssn_mul.sv ssn_ctl_pkg.sv ssn_ctl_check.sv ssn_ctl_queue.sv ssn_ctl_burst.sv ssn_ctl_queues_formal.sv
cover: read_slang --top ssn_ctl_queues_formal ssn_pkg.sv ssn_ram_1r1w.sv ssn_mul.sv ssn_ctl_pkg.sv ssn_ctl_check.sv ssn_ctl_queue.sv ssn_ctl_burst.sv ssn_ctl_queues_formal.sv
prep -top ssn_ctl_queues_formal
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
ssn_ctl_queues_formal.sv
