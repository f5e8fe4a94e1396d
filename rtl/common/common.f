ssn_pkg.sv
ssn_ram_1p.sv
ssn_ram_1r1w.sv
ssn_fifo.sv
ssn_fifo_ram.sv
ssn_pipe.sv
ssn_mul.sv
ssn_skid.sv
ssn_queue.sv
