# Extra pass of the component loop, on index 2 of 2-entry arrays

[gold]
read_slang --no-implicit-memories --top ssn_demap gold/rtl/common/ssn_pkg.sv gold/rtl/common/ssn_fifo.sv gold/rtl/common/ssn_pipe.sv gold/rtl/common/ssn_skid.sv gold/rtl/common/ssn_mul.sv gold/rtl/demap/ssn_demap_pkg.sv gold/rtl/demap/ssn_demap_tables_pkg.sv gold/rtl/demap/ssn_demap_scale.sv gold/rtl/demap/ssn_demap.sv --blackboxed-module ssn_skid --blackboxed-module ssn_mul
prep -top ssn_demap

[gate]
read_slang --no-implicit-memories --top ssn_demap gold/rtl/common/ssn_pkg.sv gold/rtl/common/ssn_fifo.sv gold/rtl/common/ssn_pipe.sv gold/rtl/common/ssn_skid.sv gold/rtl/common/ssn_mul.sv gold/rtl/demap/ssn_demap_pkg.sv gold/rtl/demap/ssn_demap_tables_pkg.sv gold/rtl/demap/ssn_demap_scale.sv gate/rtl/demap/ssn_demap.sv --blackboxed-module ssn_skid --blackboxed-module ssn_mul
prep -top ssn_demap

[strategy sat]
use sat
depth 1
timeout 300
