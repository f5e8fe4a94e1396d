// Skid buffer in a two-port RAM with a four-entry prefetch queue in flops
module ssn_eq_skid #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  localparam int unsigned PREFETCH = 4;

  logic [ADDR_W-1:0] write_addr_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic [COUNT_W-1:0] stored_q;
  logic read_pending_q;
  logic [WIDTH-1:0] read_data;
  logic [2:0] prefetch_count;
  logic push;
  logic read;
  logic unused_prefetch_ready;

  assign in_ready_o = (stored_q != COUNT_W'(DEPTH));
  assign push = in_valid_i && in_ready_o;
  assign read = (stored_q != '0) && ((prefetch_count + 3'(read_pending_q)) < 3'(PREFETCH));

  ssn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (read),
      .raddr_i(read_addr_q),
      .rdata_o(read_data),
      .we_i   (push),
      .waddr_i(write_addr_q),
      .wdata_i(in_data_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      read_addr_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (push) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
      if (read) begin
        read_addr_q <= read_addr_q + 1'b1;
      end
      if (push != read) begin
        stored_q <= push ? stored_q + 1'b1 : stored_q - 1'b1;
      end
      read_pending_q <= read;
    end
  end

  ssn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_pending_q),
      .in_ready_o (unused_prefetch_ready),
      .in_data_i  (read_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (prefetch_count)
  );

endmodule
