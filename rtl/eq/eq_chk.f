ssn_eq_chk.sv
ssn_eq_bind.sv
