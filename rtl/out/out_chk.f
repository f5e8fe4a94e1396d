ssn_out_chk.sv
ssn_out_bind.sv
