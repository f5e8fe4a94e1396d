# Reset value of hdr_wait_q, proved from reset with in_burst_q and windowed unmatched

[gold]
read_slang --no-implicit-memories --top ssn_fft_pipe gold/rtl/common/ssn_pkg.sv gold/rtl/fft/ssn_fft_pkg.sv gold/rtl/fft/ssn_fft_twiddle_pkg.sv gold/rtl/common/ssn_fifo.sv gold/rtl/common/ssn_pipe.sv gold/rtl/common/ssn_mul.sv gold/rtl/common/ssn_ram_1p.sv gold/rtl/common/macros/ssn_fakeram_model.sv gold/rtl/common/macros/fakeram7_128x64.sv gold/rtl/common/macros/fakeram7_2048x39.sv gold/rtl/common/macros/fakeram7_256x256.sv gold/rtl/common/macros/fakeram7_256x32.sv gold/rtl/common/macros/fakeram7_256x34.sv gold/rtl/common/macros/fakeram7_64x21.sv gold/rtl/common/macros/fakeram7_64x25.sv gold/rtl/common/macros/fakeram7_64x256.sv gold/rtl/common/macros/fakeram7_64x28.sv gold/rtl/common/macros/fakeram_256x128.sv gold/rtl/common/macros/fakeram_256x64.sv gold/rtl/common/macros/fakeram_32x46.sv gold/rtl/common/macros/fakeram_512x8.sv gold/rtl/common/macros/fakeram_64x20.sv gold/rtl/common/macros/fakeram_64x22.sv gold/rtl/fft/ssn_fft_bf.sv gold/rtl/fft/ssn_fft_rot.sv gold/rtl/fft/ssn_fft_cmul.sv gold/rtl/fft/ssn_fft_core.sv gold/rtl/fft/ssn_fft_out.sv gold/rtl/fft/ssn_fft_pipe.sv --blackboxed-module ssn_fft_core --blackboxed-module ssn_fft_out --blackboxed-module ssn_fifo --blackboxed-module ssn_pipe --blackboxed-module ssn_mul
prep -top ssn_fft_pipe
setattr -mod -unset blackbox =A:blackbox
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w
setattr -mod -set blackbox 1 =ssn_fft_core* =ssn_fft_out* =ssn_fifo* =ssn_pipe* =ssn_mul*

[gate]
read_slang --no-implicit-memories --top ssn_fft_pipe gold/rtl/common/ssn_pkg.sv gold/rtl/fft/ssn_fft_pkg.sv gold/rtl/fft/ssn_fft_twiddle_pkg.sv gold/rtl/common/ssn_fifo.sv gold/rtl/common/ssn_pipe.sv gold/rtl/common/ssn_mul.sv gold/rtl/common/ssn_ram_1p.sv gold/rtl/common/macros/ssn_fakeram_model.sv gold/rtl/common/macros/fakeram7_128x64.sv gold/rtl/common/macros/fakeram7_2048x39.sv gold/rtl/common/macros/fakeram7_256x256.sv gold/rtl/common/macros/fakeram7_256x32.sv gold/rtl/common/macros/fakeram7_256x34.sv gold/rtl/common/macros/fakeram7_64x21.sv gold/rtl/common/macros/fakeram7_64x25.sv gold/rtl/common/macros/fakeram7_64x256.sv gold/rtl/common/macros/fakeram7_64x28.sv gold/rtl/common/macros/fakeram_256x128.sv gold/rtl/common/macros/fakeram_256x64.sv gold/rtl/common/macros/fakeram_32x46.sv gold/rtl/common/macros/fakeram_512x8.sv gold/rtl/common/macros/fakeram_64x20.sv gold/rtl/common/macros/fakeram_64x22.sv gold/rtl/fft/ssn_fft_bf.sv gold/rtl/fft/ssn_fft_rot.sv gold/rtl/fft/ssn_fft_cmul.sv gold/rtl/fft/ssn_fft_core.sv gold/rtl/fft/ssn_fft_out.sv gate/rtl/fft/ssn_fft_pipe.sv --blackboxed-module ssn_fft_core --blackboxed-module ssn_fft_out --blackboxed-module ssn_fifo --blackboxed-module ssn_pipe --blackboxed-module ssn_mul
prep -top ssn_fft_pipe
setattr -mod -unset blackbox =A:blackbox
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w
setattr -mod -set blackbox 1 =ssn_fft_core* =ssn_fft_out* =ssn_fifo* =ssn_pipe* =ssn_mul*

[match ssn_fft_pipe]
gold-nomatch hdr_wait_q
gold-nomatch in_burst_q
gold-nomatch windowed
gate-nomatch hdr_wait_q
gate-nomatch in_burst_q
gate-nomatch windowed

[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
timeout 600
