ssn_pilot_chk.sv
ssn_pilot_bind.sv
