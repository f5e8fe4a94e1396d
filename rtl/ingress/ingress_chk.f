ssn_ingress_chk.sv
ssn_ingress_bind.sv
