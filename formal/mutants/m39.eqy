# Reset value of write_back_q, proved from reset with the group state unmatched
# at LANES = 96 and two soft entries

[gold]
read_slang --no-implicit-memories -G LANES=96 -G SOFT_ENTRIES=2 --top ssn_ldpc_soft gold/rtl/common/ssn_pkg.sv gold/rtl/ldpc/ssn_ldpc_pkg.sv gold/rtl/common/ssn_ram_1p.sv gold/rtl/common/macros/ssn_fakeram_model.sv gold/rtl/common/macros/fakeram7_128x64.sv gold/rtl/common/macros/fakeram7_2048x39.sv gold/rtl/common/macros/fakeram7_256x256.sv gold/rtl/common/macros/fakeram7_256x32.sv gold/rtl/common/macros/fakeram7_256x34.sv gold/rtl/common/macros/fakeram7_64x21.sv gold/rtl/common/macros/fakeram7_64x25.sv gold/rtl/common/macros/fakeram7_64x256.sv gold/rtl/common/macros/fakeram7_64x28.sv gold/rtl/common/macros/fakeram_256x128.sv gold/rtl/common/macros/fakeram_256x64.sv gold/rtl/common/macros/fakeram_32x46.sv gold/rtl/common/macros/fakeram_512x8.sv gold/rtl/common/macros/fakeram_64x20.sv gold/rtl/common/macros/fakeram_64x22.sv gold/rtl/ldpc/ssn_ldpc_soft.sv --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_32x46 --blackboxed-module fakeram_512x8 --blackboxed-module fakeram_64x20 --blackboxed-module fakeram_64x22
prep -top ssn_ldpc_soft
setattr -mod -unset blackbox =A:blackbox
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w
setattr -mod -set blackbox 1 =fakeram*

[gate]
read_slang --no-implicit-memories -G LANES=96 -G SOFT_ENTRIES=2 --top ssn_ldpc_soft gold/rtl/common/ssn_pkg.sv gold/rtl/ldpc/ssn_ldpc_pkg.sv gold/rtl/common/ssn_ram_1p.sv gold/rtl/common/macros/ssn_fakeram_model.sv gold/rtl/common/macros/fakeram7_128x64.sv gold/rtl/common/macros/fakeram7_2048x39.sv gold/rtl/common/macros/fakeram7_256x256.sv gold/rtl/common/macros/fakeram7_256x32.sv gold/rtl/common/macros/fakeram7_256x34.sv gold/rtl/common/macros/fakeram7_64x21.sv gold/rtl/common/macros/fakeram7_64x25.sv gold/rtl/common/macros/fakeram7_64x256.sv gold/rtl/common/macros/fakeram7_64x28.sv gold/rtl/common/macros/fakeram_256x128.sv gold/rtl/common/macros/fakeram_256x64.sv gold/rtl/common/macros/fakeram_32x46.sv gold/rtl/common/macros/fakeram_512x8.sv gold/rtl/common/macros/fakeram_64x20.sv gold/rtl/common/macros/fakeram_64x22.sv gate/rtl/ldpc/ssn_ldpc_soft.sv --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_32x46 --blackboxed-module fakeram_512x8 --blackboxed-module fakeram_64x20 --blackboxed-module fakeram_64x22
prep -top ssn_ldpc_soft
setattr -mod -unset blackbox =A:blackbox
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w
setattr -mod -set blackbox 1 =fakeram*

[match ssn_ldpc_soft]
gold-match *.u_macro
gold-nomatch write_back_q
gold-nomatch busy_q
gold-nomatch p1_valid_q
gold-nomatch p2_valid_q
gold-nomatch p3_valid_q
gold-nomatch load_end
gold-nomatch push
gold-nomatch write_lagged
gold-nomatch write_drain
gold-nomatch write_go
gold-nomatch bank_write
gold-nomatch g_bank*
gate-nomatch write_back_q
gate-nomatch busy_q
gate-nomatch p1_valid_q
gate-nomatch p2_valid_q
gate-nomatch p3_valid_q
gate-nomatch load_end
gate-nomatch push
gate-nomatch write_lagged
gate-nomatch write_drain
gate-nomatch write_go
gate-nomatch bank_write
gate-nomatch g_bank*

[collect ssn_ldpc_soft]
group slot_q
group entry_llr_q
group app_llr_o
group write_data
group sum_llr
group new_llr_i

[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
timeout 1800
