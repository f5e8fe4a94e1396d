// Checkers on the common primitives
bind ssn_fifo ssn_common_chk #(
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

bind ssn_pipe ssn_common_chk #(
    .KIND   (1),
    .WIDTH  (WIDTH),
    .DEPTH  (2),
    .ADDR_W (1),
    .COUNT_W(1)
) u_common_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (in_valid_i),
    .in_ready_i  (in_ready_o),
    .in_data_i   (in_data_i),
    .out_valid_i (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_data_i  (out_data_o),
    .count_i     (1'b0),
    .read_i      (1'b0),
    .read_addr_i (1'b0),
    .write_i     (1'b0),
    .write_addr_i(1'b0)
);

bind ssn_ram_1p ssn_common_chk #(
    .KIND   (2),
    .WIDTH  (1),
    .DEPTH  (DEPTH),
    .ADDR_W (ADDR_W),
    .COUNT_W(1)
) u_common_chk (
    .clk_i       (clk_i),
    .rst_ni      (1'b1),
    .in_valid_i  (1'b0),
    .in_ready_i  (1'b0),
    .in_data_i   (1'b0),
    .out_valid_i (1'b0),
    .out_ready_i (1'b0),
    .out_data_i  (1'b0),
    .count_i     (1'b0),
    .read_i      (en_i && !we_i),
    .read_addr_i (addr_i),
    .write_i     (en_i && we_i),
    .write_addr_i(addr_i)
);

bind ssn_ram_1r1w ssn_common_chk #(
    .KIND   (3),
    .WIDTH  (1),
    .DEPTH  (DEPTH),
    .ADDR_W (ADDR_W),
    .COUNT_W(1)
) u_common_chk (
    .clk_i       (clk_i),
    .rst_ni      (1'b1),
    .in_valid_i  (1'b0),
    .in_ready_i  (1'b0),
    .in_data_i   (1'b0),
    .out_valid_i (1'b0),
    .out_ready_i (1'b0),
    .out_data_i  (1'b0),
    .count_i     (1'b0),
    .read_i      (re_i),
    .read_addr_i (raddr_i),
    .write_i     (we_i),
    .write_addr_i(waddr_i)
);

bind ssn_skid ssn_common_chk #(
    .KIND   (4),
    .WIDTH  (WIDTH),
    .DEPTH  (2),
    .ADDR_W (1),
    .COUNT_W(1)
) u_common_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (in_valid_i),
    .in_ready_i  (in_ready_o),
    .in_data_i   (in_data_i),
    .out_valid_i (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_data_i  (out_data_o),
    .count_i     (1'b0),
    .read_i      (1'b0),
    .read_addr_i (1'b0),
    .write_i     (1'b0),
    .write_addr_i(1'b0)
);
