[tasks]
prove_d5
prove_d6
prove_d3
prove_d2
cover

[options]
prove_d5: mode prove
prove_d6: mode prove
prove_d3: mode prove
prove_d2: mode prove
cover: mode cover
cover: depth 24

[engines]
prove_d5: abc pdr
prove_d6: abc pdr
prove_d3: abc pdr
prove_d2: abc pdr
cover: smtbmc yices

[script]
prove_d5: read_slang -G DEPTH=5 --top ssn_fifo_ram_formal ssn_ram_1r1w.sv ssn_fifo_ram.sv ssn_fifo_ram_formal.sv
prove_d6: read_slang -G DEPTH=6 --top ssn_fifo_ram_formal ssn_ram_1r1w.sv ssn_fifo_ram.sv ssn_fifo_ram_formal.sv
prove_d3: read_slang -G DEPTH=3 --top ssn_fifo_ram_formal ssn_ram_1r1w.sv ssn_fifo_ram.sv ssn_fifo_ram_formal.sv
prove_d2: read_slang -G DEPTH=2 --top ssn_fifo_ram_formal ssn_ram_1r1w.sv ssn_fifo_ram.sv ssn_fifo_ram_formal.sv
cover: read_slang -G DEPTH=5 --top ssn_fifo_ram_formal ssn_ram_1r1w.sv ssn_fifo_ram.sv ssn_fifo_ram_formal.sv
prep -top ssn_fifo_ram_formal
flatten
memory_map
opt_clean

[files]
../../rtl/common/ssn_ram_1r1w.sv
../../rtl/common/ssn_fifo_ram.sv
ssn_fifo_ram_formal.sv
