[tasks]
bmc_s6_s6
bmc_s7_u5

[options]
mode bmc
depth 6

[engines]
smtbmc bitwuzla

[script]
bmc_s6_s6: read_slang -G A_W=6 -G B_W=6 -G A_SIGNED=1 -G B_SIGNED=1 --top ssn_mul_formal ssn_mul.sv ssn_mul_formal.sv
bmc_s7_u5: read_slang -G A_W=7 -G B_W=5 -G A_SIGNED=1 -G B_SIGNED=0 --top ssn_mul_formal ssn_mul.sv ssn_mul_formal.sv
prep -top ssn_mul_formal
flatten
opt_clean

[files]
../../rtl/common/ssn_mul.sv
ssn_mul_formal.sv
