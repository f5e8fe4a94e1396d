ssn_pilot_pkg.sv
ssn_pilot_cordic.sv
ssn_pilot_phase.sv
ssn_pilot.sv
