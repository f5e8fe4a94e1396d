ssn_deint_pkg.sv
ssn_deint_pick.sv
ssn_deint_rows.sv
ssn_deint_pool.sv
ssn_deint.sv
