`verilator_config
// The shared package defines constants for every unit, so most are unused in any one build
lint_off -rule UNUSEDPARAM -file "*/common/ssn_pkg.sv"
