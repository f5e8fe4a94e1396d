// Checkers on ssn_queue: stream order as for ssn_fifo, then its own flags
bind ssn_queue ssn_common_chk #(
    .KIND   (0),
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .ADDR_W (1),
    .COUNT_W(COUNT_W)
) u_common_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (in_valid_i),
    .in_ready_i  (in_ready_o),
    .in_data_i   (in_data_i),
    .out_valid_i (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_data_i  (out_data_o),
    .count_i     (count_o),
    .read_i      (1'b0),
    .read_addr_i (1'b0),
    .write_i     (1'b0),
    .write_addr_i(1'b0)
);

bind ssn_queue ssn_queue_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_queue_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (in_valid_i),
    .in_ready_o  (in_ready_o),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .count_o     (count_o),
    .head_valid_q(head_valid_q),
    .ready_q     (ready_q)
);
