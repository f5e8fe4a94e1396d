-F ../../rtl/common/common.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/common/common_chk.f
-F ../../rtl/ldpc/ldpc.f
-F ../../rtl/ldpc/ldpc_chk.f
tb_fer.sv
