[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top ssn_ldpc_soft_formal ssn_pkg.sv ssn_ram_1p.sv ssn_ldpc_soft.sv ssn_ldpc_soft_formal.sv
prep -top ssn_ldpc_soft_formal
flatten
memory_map
opt -fast
stat

[files]
../../rtl/common/ssn_pkg.sv
../../rtl/common/ssn_ram_1p.sv
../../rtl/ldpc/ssn_ldpc_soft.sv
ssn_ldpc_soft_formal.sv
