# Low CRC share from a slice two bits wider than the function argument

[gold]
read_slang --no-implicit-memories --top ssn_out gold/rtl/common/ssn_pkg.sv gold/rtl/common/ssn_ram_1r1w.sv gold/rtl/common/ssn_skid.sv gold/rtl/common/macros/ssn_fakeregfile_model.sv gold/rtl/common/macros/fakeregfile_128x64.sv gold/rtl/common/macros/fakeregfile_32x46.sv gold/rtl/common/macros/fakeregfile_64x64.sv gold/rtl/out/ssn_out.sv --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module ssn_skid
prep -top ssn_out

[gate]
read_slang --no-implicit-memories --top ssn_out gold/rtl/common/ssn_pkg.sv gold/rtl/common/ssn_ram_1r1w.sv gold/rtl/common/ssn_skid.sv gold/rtl/common/macros/ssn_fakeregfile_model.sv gold/rtl/common/macros/fakeregfile_128x64.sv gold/rtl/common/macros/fakeregfile_32x46.sv gold/rtl/common/macros/fakeregfile_64x64.sv gate/rtl/out/ssn_out.sv --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module ssn_skid
prep -top ssn_out

[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
timeout 600
