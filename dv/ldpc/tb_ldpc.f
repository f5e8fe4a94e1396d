-F ../../rtl/common/common.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/common/common_chk.f
-F ../../rtl/ldpc/ldpc.f
-F ../../rtl/ldpc/ldpc_chk.f
tb_ldpc.sv
tb_ldpc_l96.sv
tb_ldpc_l384.sv
tb_ldpc_llr5.sv
tb_ldpc_llr7.sv
tb_ldpc_soft0.sv
