ssn_common_chk.sv
ssn_common_bind.sv
