ssn_sync_chk.sv
ssn_sync_index_sva.sv
ssn_sync_bind.sv
