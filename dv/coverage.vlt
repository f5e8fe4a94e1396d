`verilator_config
// Points go on the RTL alone, not on the testbenches, bound checkers or macro models
coverage_off -file "*/dv/*tb*.sv"
coverage_off -file "*/dv/top/ctl/ssn_top_ctl_*.sv"
coverage_off -file "*/rtl/common/macros/*"
coverage_off -file "*_chk.sv"
coverage_off -file "*_bind.sv"
coverage_off -file "*_sva.sv"

// The decoder's rotator is excluded. Its case statement is generated once per
// lane and level, so its points made its share of the top-level model's C++
// five times larger (42 of 105 MB), and every decoder test checks its output
// bit for bit.
coverage_off -file "*/rtl/ldpc/ssn_ldpc_rotate.sv"
