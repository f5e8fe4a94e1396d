ssn_deint_chk.sv
ssn_deint_bind.sv
