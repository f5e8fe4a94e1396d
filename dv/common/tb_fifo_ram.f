-F ../../rtl/common/common.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/common/common_chk.f
tb_fifo_ram_case.sv
tb_fifo_ram.sv
