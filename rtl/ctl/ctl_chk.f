ssn_ctl_chk.sv
ssn_ctl_coef_sva.sv
ssn_ctl_kill_sva.sv
ssn_ctl_queues_sva.sv
ssn_ctl_bind.sv
