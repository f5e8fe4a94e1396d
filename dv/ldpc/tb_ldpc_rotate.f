-F ../../rtl/common/common.f
-F ../../rtl/common/common_chk.f
../../rtl/ldpc/ssn_ldpc_rotate.sv
tb_ldpc_rotate.sv
tb_ldpc_rotate_l96.sv
tb_ldpc_rotate_l384.sv
