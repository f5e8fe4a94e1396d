# Unused wire reduced with OR instead of XOR

[gold]
read_slang --no-implicit-memories --top ssn_fft gold/rtl/common/ssn_pkg.sv gold/rtl/fft/ssn_fft_pkg.sv gold/rtl/fft/ssn_fft_twiddle_pkg.sv gold/rtl/common/ssn_fifo.sv gold/rtl/common/ssn_pipe.sv gold/rtl/common/ssn_mul.sv gold/rtl/common/ssn_ram_1p.sv gold/rtl/common/macros/ssn_fakeram_model.sv gold/rtl/common/macros/fakeram7_128x64.sv gold/rtl/common/macros/fakeram7_2048x39.sv gold/rtl/common/macros/fakeram7_256x256.sv gold/rtl/common/macros/fakeram7_256x32.sv gold/rtl/common/macros/fakeram7_256x34.sv gold/rtl/common/macros/fakeram7_64x21.sv gold/rtl/common/macros/fakeram7_64x25.sv gold/rtl/common/macros/fakeram7_64x256.sv gold/rtl/common/macros/fakeram7_64x28.sv gold/rtl/common/macros/fakeram_256x128.sv gold/rtl/common/macros/fakeram_256x64.sv gold/rtl/common/macros/fakeram_32x46.sv gold/rtl/common/macros/fakeram_512x8.sv gold/rtl/common/macros/fakeram_64x20.sv gold/rtl/common/macros/fakeram_64x22.sv gold/rtl/fft/ssn_fft_bf.sv gold/rtl/fft/ssn_fft_rot.sv gold/rtl/fft/ssn_fft_cmul.sv gold/rtl/fft/ssn_fft_core.sv gold/rtl/fft/ssn_fft_out.sv gold/rtl/fft/ssn_fft_pipe.sv gold/rtl/fft/ssn_fft_merge.sv gold/rtl/fft/ssn_fft_ring.sv gold/rtl/fft/ssn_fft.sv --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_32x46 --blackboxed-module fakeram_512x8 --blackboxed-module fakeram_64x20 --blackboxed-module fakeram_64x22 --blackboxed-module ssn_fft_pipe --blackboxed-module ssn_fft_ring --blackboxed-module ssn_fft_merge
prep -top ssn_fft

[gate]
read_slang --no-implicit-memories --top ssn_fft gold/rtl/common/ssn_pkg.sv gold/rtl/fft/ssn_fft_pkg.sv gold/rtl/fft/ssn_fft_twiddle_pkg.sv gold/rtl/common/ssn_fifo.sv gold/rtl/common/ssn_pipe.sv gold/rtl/common/ssn_mul.sv gold/rtl/common/ssn_ram_1p.sv gold/rtl/common/macros/ssn_fakeram_model.sv gold/rtl/common/macros/fakeram7_128x64.sv gold/rtl/common/macros/fakeram7_2048x39.sv gold/rtl/common/macros/fakeram7_256x256.sv gold/rtl/common/macros/fakeram7_256x32.sv gold/rtl/common/macros/fakeram7_256x34.sv gold/rtl/common/macros/fakeram7_64x21.sv gold/rtl/common/macros/fakeram7_64x25.sv gold/rtl/common/macros/fakeram7_64x256.sv gold/rtl/common/macros/fakeram7_64x28.sv gold/rtl/common/macros/fakeram_256x128.sv gold/rtl/common/macros/fakeram_256x64.sv gold/rtl/common/macros/fakeram_32x46.sv gold/rtl/common/macros/fakeram_512x8.sv gold/rtl/common/macros/fakeram_64x20.sv gold/rtl/common/macros/fakeram_64x22.sv gold/rtl/fft/ssn_fft_bf.sv gold/rtl/fft/ssn_fft_rot.sv gold/rtl/fft/ssn_fft_cmul.sv gold/rtl/fft/ssn_fft_core.sv gold/rtl/fft/ssn_fft_out.sv gold/rtl/fft/ssn_fft_pipe.sv gold/rtl/fft/ssn_fft_merge.sv gold/rtl/fft/ssn_fft_ring.sv gate/rtl/fft/ssn_fft.sv --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_32x46 --blackboxed-module fakeram_512x8 --blackboxed-module fakeram_64x20 --blackboxed-module fakeram_64x22 --blackboxed-module ssn_fft_pipe --blackboxed-module ssn_fft_ring --blackboxed-module ssn_fft_merge
prep -top ssn_fft

[match ssn_fft]
gold-nomatch unused
gate-nomatch unused

[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
timeout 600
