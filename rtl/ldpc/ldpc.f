ssn_ldpc_table_pkg.sv
ssn_ldpc_pkg.sv
ssn_ldpc_rotate.sv
ssn_ldpc_cnu.sv
ssn_ldpc_conv.sv
ssn_ldpc_core.sv
ssn_ldpc_load.sv
ssn_ldpc_soft.sv
ssn_ldpc_out.sv
ssn_ldpc.sv
