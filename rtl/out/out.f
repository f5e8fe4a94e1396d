ssn_out.sv
