# Mutant 38 under the decoder's kill input rule: k-induction on a miter of
# ssn_ldpc_soft and its mutant from reset, at LANES = 96 and two soft entries

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories -G LANES=96 -G SOFT_ENTRIES=2 --top ssn_ldpc_soft gold/common/ssn_pkg.sv gold/ssn_ldpc_pkg.sv gold/common/ssn_ram_1p.sv gold/common/macros/*.sv gold/ssn_ldpc_soft.sv --blackboxed-module ssn_ram_1p
hierarchy -top ssn_ldpc_soft
expose -evert ssn_ldpc_soft/c:*u_ram*
expose -dff ssn_ldpc_soft/w:*_q
rename ssn_ldpc_soft ssn_ldpc_soft_gold
design -stash gold
read_slang --no-implicit-memories -G LANES=96 -G SOFT_ENTRIES=2 --top ssn_ldpc_soft gold/common/ssn_pkg.sv gold/ssn_ldpc_pkg.sv gold/common/ssn_ram_1p.sv gold/common/macros/*.sv gate/ssn_ldpc_soft.sv --blackboxed-module ssn_ram_1p
hierarchy -top ssn_ldpc_soft
expose -evert ssn_ldpc_soft/c:*u_ram*
expose -dff ssn_ldpc_soft/w:*_q
rename ssn_ldpc_soft ssn_ldpc_soft_gate
design -copy-from gold -as ssn_ldpc_soft_gold ssn_ldpc_soft_gold
read_verilog -formal -sv m38_formal.sv
prep -top ssn_ldpc_soft_m38_formal
flatten
opt_clean

[files]
gold/common gold/rtl/common
gold/ssn_ldpc_pkg.sv gold/rtl/ldpc/ssn_ldpc_pkg.sv
gold/ssn_ldpc_soft.sv gold/rtl/ldpc/ssn_ldpc_soft.sv
gate/ssn_ldpc_soft.sv gate/rtl/ldpc/ssn_ldpc_soft.sv
m38_formal.sv gold/formal/mutants/m38_formal.sv
