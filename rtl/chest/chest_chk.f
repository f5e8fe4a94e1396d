ssn_chest_chk.sv
ssn_chest_bind.sv
