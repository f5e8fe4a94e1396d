ssn_demap_pkg.sv
ssn_demap_tables_pkg.sv
ssn_demap_scale.sv
ssn_demap.sv
