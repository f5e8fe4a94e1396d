`verilator_config
// Points go on the RTL alone, not on the testbenches, bound checkers or macro models
coverage_off -file "*/dv/*tb*.sv"
coverage_off -file "*/dv/top/ctl/ssn_top_ctl_*.sv"
coverage_off -file "*/rtl/common/macros/*"
coverage_off -file "*_chk.sv"
coverage_off -file "*_bind.sv"
coverage_off -file "*_sva.sv"
