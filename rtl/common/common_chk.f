ssn_common_chk.sv
ssn_common_bind.sv
ssn_fifo_ram_chk.sv
ssn_fifo_ram_bind.sv
ssn_mul_chk.sv
ssn_mul_bind.sv
ssn_queue_chk.sv
ssn_queue_bind.sv
