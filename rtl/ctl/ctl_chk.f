ssn_ctl_chk.sv
ssn_ctl_bind.sv
