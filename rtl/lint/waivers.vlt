`verilator_config
// Packages define named widths and constants for several modules, so any one build uses a subset
lint_off -rule UNUSEDPARAM -file "*ssn_*pkg.sv"
