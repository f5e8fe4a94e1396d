# Extra pass of the tap input loop, on tap 12 of 12-tap arrays. The frequency
# filter behind tap_input is cut off and the multipliers are opaque boxes.

[gold]
read_slang --no-implicit-memories --top ssn_chest_ant gold/rtl/common/ssn_pkg.sv gold/rtl/common/ssn_ram_1r1w.sv gold/rtl/common/ssn_mul.sv gold/rtl/common/macros/ssn_fakeregfile_model.sv gold/rtl/common/macros/fakeregfile_128x64.sv gold/rtl/common/macros/fakeregfile_32x46.sv gold/rtl/common/macros/fakeregfile_64x64.sv gold/rtl/chest/ssn_chest_add.sv gold/rtl/chest/ssn_chest_ant.sv --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module ssn_mul
prep -top ssn_chest_ant
expose w:tap_input
delete -port w:h_o
opt_clean -purge

[gate]
read_slang --no-implicit-memories --top ssn_chest_ant gold/rtl/common/ssn_pkg.sv gold/rtl/common/ssn_ram_1r1w.sv gold/rtl/common/ssn_mul.sv gold/rtl/common/macros/ssn_fakeregfile_model.sv gold/rtl/common/macros/fakeregfile_128x64.sv gold/rtl/common/macros/fakeregfile_32x46.sv gold/rtl/common/macros/fakeregfile_64x64.sv gold/rtl/chest/ssn_chest_add.sv gate/rtl/chest/ssn_chest_ant.sv --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module ssn_mul
prep -top ssn_chest_ant
expose w:tap_input
delete -port w:h_o
opt_clean -purge

[collect ssn_chest_ant]
group clk_i
group en_i
group hist_we_i
group hist_slot_i
group hist_waddr_i
group hist_wdata_i
group hist_re_i
group hist_raddr_i
group s1_base_i
group s1_count_i
group s1_taps_i
group s7_shift_i
group s7_delta_i
group hist_rdata
group pilot_s2
group time_taps_s2
group tmul_tap
group tmul_pilot
group tprod_s4
group tre_sum
group tim_sum
group tre_s5
group tim_s5
group tre_pair
group tim_pair
group tre_s6
group tim_s6
group tre_s7
group tim_s7
group window_q
group window_next
group carrier0_q
group tap_input
group g_slot*
group g_time_mul*
group g_time_sum*
group g_time_pair*

[strategy sat]
use sat
depth 1
timeout 60

[strategy pdr]
use sby
engine abc pdr
timeout 600
