ssn_sync_chk.sv
ssn_sync_bind.sv
