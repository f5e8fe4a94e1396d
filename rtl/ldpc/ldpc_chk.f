ssn_ldpc_chk.sv
ssn_ldpc_soft_chk.sv
ssn_ldpc_bind.sv
