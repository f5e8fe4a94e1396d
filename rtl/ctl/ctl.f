ssn_ctl_pkg.sv
ssn_ctl_axil.sv
ssn_ctl_queue.sv
ssn_ctl_check.sv
ssn_ctl_coef.sv
ssn_ctl_track.sv
ssn_ctl_burst.sv
ssn_ctl_regs.sv
ssn_ctl.sv
