`verilator_config
// Decoder unit builds. The rotator's points took the 96-lane build from 2 to
// 19 CPU minutes, and the rotator's own test measures it.
coverage_off -file "*/rtl/ldpc/ssn_ldpc_rotate.sv"
