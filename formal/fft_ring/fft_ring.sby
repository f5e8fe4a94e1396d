[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 20

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top ssn_fft_ring_formal ssn_pkg.sv ssn_fft_pkg.sv ssn_fft_twiddle_pkg.sv ssn_fifo.sv ssn_pipe.sv ssn_mul.sv ssn_ram_1r1w.sv ssn_ram_1p.sv ssn_fakeram_model.sv fakeram7_128x64.sv fakeram7_256x34.sv fakeram_256x64.sv fakeram_64x20.sv ssn_fft_bf.sv ssn_fft_rot.sv ssn_fft_cmul.sv ssn_fft_core.sv ssn_fft_out.sv ssn_fft_pipe.sv ssn_fft_ring_formal.sv
prep -top ssn_fft_ring_formal
cutpoint w:u_dut.frame_last w:u_dut.read_count w:u_dut.read_first w:u_dut.fire w:u_dut.fire_last w:u_dut.fire_lane w:u_dut.fire_used w:u_dut.fire_carrier w:u_dut.fire_iq w:u_dut.fire_sat
opt_clean
memory_map
opt -fast
stat

[files]
../../rtl/common/ssn_pkg.sv
../../rtl/common/ssn_fifo.sv
../../rtl/common/ssn_pipe.sv
../../rtl/common/ssn_mul.sv
../../rtl/common/ssn_ram_1r1w.sv
../../rtl/common/ssn_ram_1p.sv
../../rtl/common/macros/ssn_fakeram_model.sv
../../rtl/common/macros/fakeram7_128x64.sv
../../rtl/common/macros/fakeram7_256x34.sv
../../rtl/common/macros/fakeram_256x64.sv
../../rtl/common/macros/fakeram_64x20.sv
../../rtl/fft/ssn_fft_pkg.sv
../../rtl/fft/ssn_fft_twiddle_pkg.sv
../../rtl/fft/ssn_fft_bf.sv
../../rtl/fft/ssn_fft_rot.sv
../../rtl/fft/ssn_fft_cmul.sv
../../rtl/fft/ssn_fft_core.sv
../../rtl/fft/ssn_fft_out.sv
../../rtl/fft/ssn_fft_pipe.sv
ssn_fft_ring_formal.sv
