[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 16
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc yices
prove: smtbmc yices
cover: smtbmc yices

[script]
bmc: read_slang --top ssn_deint_pool_formal ssn_pkg.sv ssn_ram_1r1w.sv ssn_ram_1p.sv ssn_fakeram_model.sv ssn_fakeregfile_model.sv fakeram_64x20.sv fakeram7_128x64.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram_64x22.sv fakeram7_64x256.sv fakeregfile_64x64.sv fakeregfile_32x46.sv fakeregfile_128x64.sv ssn_pipe.sv ssn_skid.sv ssn_queue.sv ssn_fifo.sv ssn_deint_pkg.sv ssn_deint_pick.sv ssn_deint_rows.sv ssn_deint_pool.sv ssn_deint.sv ssn_deint_pool_formal.sv
cover: read_slang --top ssn_deint_pool_formal ssn_pkg.sv ssn_ram_1r1w.sv ssn_ram_1p.sv ssn_fakeram_model.sv ssn_fakeregfile_model.sv fakeram_64x20.sv fakeram7_128x64.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram_64x22.sv fakeram7_64x256.sv fakeregfile_64x64.sv fakeregfile_32x46.sv fakeregfile_128x64.sv ssn_pipe.sv ssn_skid.sv ssn_queue.sv ssn_fifo.sv ssn_deint_pkg.sv ssn_deint_pick.sv ssn_deint_rows.sv ssn_deint_pool.sv ssn_deint.sv ssn_deint_pool_formal.sv
prove: read_slang -D SSN_LEMMAS --top ssn_deint_pool_formal ssn_pkg.sv ssn_ram_1r1w.sv ssn_ram_1p.sv ssn_fakeram_model.sv ssn_fakeregfile_model.sv fakeram_64x20.sv fakeram7_128x64.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram_64x22.sv fakeram7_64x256.sv fakeregfile_64x64.sv fakeregfile_32x46.sv fakeregfile_128x64.sv ssn_pipe.sv ssn_skid.sv ssn_queue.sv ssn_fifo.sv ssn_deint_pkg.sv ssn_deint_pick.sv ssn_deint_rows.sv ssn_deint_pool.sv ssn_deint.sv ssn_deint_pool_formal.sv
prep -top ssn_deint_pool_formal
cutpoint w:u_dut.u_pool.bank_rdata w:u_dut.u_pool.side_rdata w:u_dut.u_pool.s1_rmw
cutpoint w:u_dut.div_count_q w:u_dut.row_q
cutpoint w:u_dut.op_valid w:u_dut.op w:u_dut.op_col w:u_dut.op_bank w:u_dut.op_data w:u_dut.fit_a w:u_dut.fit_ab w:u_dut.rows_busy
cutpoint w:u_dut.side_we w:u_dut.side_waddr w:u_dut.side_wdata
opt_clean
memory_map
opt -fast
stat

[files]
../../rtl/common/ssn_pkg.sv
../../rtl/common/ssn_ram_1r1w.sv
../../rtl/common/ssn_ram_1p.sv
../../rtl/common/ssn_pipe.sv
../../rtl/common/ssn_skid.sv
../../rtl/common/ssn_queue.sv
../../rtl/common/ssn_fifo.sv
../../rtl/common/macros/ssn_fakeram_model.sv
../../rtl/common/macros/ssn_fakeregfile_model.sv
../../rtl/common/macros/fakeram_64x20.sv
../../rtl/common/macros/fakeram_64x22.sv
../../rtl/common/macros/fakeram7_128x64.sv
../../rtl/common/macros/fakeram7_64x21.sv
../../rtl/common/macros/fakeram7_64x25.sv
../../rtl/common/macros/fakeram7_64x28.sv
../../rtl/common/macros/fakeram7_64x256.sv
../../rtl/common/macros/fakeregfile_64x64.sv
../../rtl/common/macros/fakeregfile_32x46.sv
../../rtl/common/macros/fakeregfile_128x64.sv
../../rtl/deint/ssn_deint_pkg.sv
../../rtl/deint/ssn_deint_pick.sv
../../rtl/deint/ssn_deint_rows.sv
../../rtl/deint/ssn_deint_pool.sv
../../rtl/deint/ssn_deint.sv
ssn_deint_pool_formal.sv
