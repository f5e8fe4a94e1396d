ssn_eq_pkg.sv
ssn_eq_tables_pkg.sv
ssn_eq_recip.sv
ssn_eq_lane.sv
ssn_eq_stats.sv
ssn_eq_skid.sv
ssn_eq.sv
