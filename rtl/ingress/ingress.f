ssn_ingress_rotate.sv
ssn_ingress_feeder.sv
ssn_ingress.sv
