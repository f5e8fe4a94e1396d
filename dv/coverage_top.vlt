`verilator_config
// Top-level builds only. The check node unit is built once per decoder lane,
// so at 384 lanes it held 70 % of the top-level model's points (37,632 of
// 54,005). Its lines are measured in the decoder's unit builds instead.
coverage_off -file "*/rtl/ldpc/ssn_ldpc_cnu.sv"

// The decoder's rotator generates its case statement once per lane and level,
// and its points made the decoder's share of the top-level model's C++ five
// times larger. Its own unit test measures it.
coverage_off -file "*/rtl/ldpc/ssn_ldpc_rotate.sv"
