ssn_demap_chk.sv
ssn_demap_bind.sv
