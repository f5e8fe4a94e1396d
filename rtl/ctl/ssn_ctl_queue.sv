// First-word-fall-through queue on a 1R1W RAM. The two oldest entries sit in
// an output buffer of flops so that the head changes in the cycle after a pop
// and a push into a near-empty queue is visible in the next cycle. The RAM
// holds the rest and is read ahead whenever the buffer has room; the caller
// never pushes into a full queue and never pops an empty one.
module ssn_ctl_queue #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] push_data_i,
    input  logic               pop_i,
    output logic               head_valid_o,
    output logic [  WIDTH-1:0] head_data_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned BUF_ENTRIES = 2;

  logic [WIDTH-1:0] buf_q[BUF_ENTRIES];
  logic [1:0] buf_count_q;
  logic [1:0] buf_after_pop;
  logic read_pending_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] ram_count_q;
  logic [COUNT_W-1:0] count_q;
  logic ram_empty;
  logic bypass;
  logic ram_push;
  logic ram_read;
  logic append;
  logic [WIDTH-1:0] append_data;
  logic [WIDTH-1:0] ram_rdata;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign ram_empty = (ram_count_q == '0);
  assign buf_after_pop = buf_count_q - {1'b0, pop_i};

  // A push skips the RAM only while everything older is in the buffer
  assign bypass = push_i && ram_empty && !read_pending_q && (buf_after_pop < 2'(BUF_ENTRIES));
  assign ram_push = push_i && !bypass;
  assign ram_read = !ram_empty && ((buf_after_pop + {1'b0, read_pending_q}) < 2'(BUF_ENTRIES));

  assign append = read_pending_q || bypass;
  assign append_data = read_pending_q ? ram_rdata : push_data_i;

  ssn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (ram_read),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata),
      .we_i   (ram_push),
      .waddr_i(write_ptr_q),
      .wdata_i(push_data_i)
  );

  // Output buffer
  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      if (buf_count_q == 2'd2) begin
        buf_q[0] <= buf_q[1];
      end else if (append) begin
        buf_q[0] <= append_data;
      end
    end else if (append && buf_count_q == 2'd0) begin
      buf_q[0] <= append_data;
    end
    if (append && buf_after_pop == 2'd1) begin
      buf_q[1] <= append_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_count_q    <= '0;
      read_pending_q <= 1'b0;
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      ram_count_q    <= '0;
      count_q        <= '0;
    end else begin
      buf_count_q    <= buf_after_pop + {1'b0, append};
      read_pending_q <= ram_read;
      if (ram_push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (ram_read) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (ram_push != ram_read) begin
        ram_count_q <= ram_push ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      if (push_i != pop_i) begin
        count_q <= push_i ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  assign head_valid_o = (buf_count_q != '0);
  assign head_data_o = buf_q[0];
  assign count_o = count_q;

endmodule
