-F ../../rtl/common/common.f
-F ../../rtl/common/common_chk.f
-F ../../rtl/demap/demap.f
-F ../../rtl/demap/demap_chk.f
ssn_demap_tb.sv
ssn_demap_tb_llr5.sv
ssn_demap_tb_llr7.sv
