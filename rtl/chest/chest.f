ssn_chest_coef.sv
ssn_chest_add.sv
ssn_chest_ant.sv
ssn_chest.sv
