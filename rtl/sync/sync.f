ssn_sync_pkg.sv
ssn_sync_pre_table_pkg.sv
ssn_sync_acorr.sv
ssn_sync_detect.sv
ssn_sync_fine.sv
ssn_sync_vector.sv
ssn_sync.sv
