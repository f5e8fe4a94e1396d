// Synchronous FIFO on a 1R1W RAM, with the ports and cycle behaviour of
// ssn_fifo. The two oldest entries sit in an output stage of flops (head and
// next), and the RAM holds the rest and is read ahead whenever the stage has
// room. A push goes straight into the stage while the RAM is empty, so a
// push into an empty FIFO shows in the next cycle and a pop every cycle never
// leaves a bubble.
module ssn_fifo_ram #(
    parameter  int unsigned WIDTH       = 32,
    parameter  int unsigned DEPTH       = 32,
    localparam int unsigned STAGE_DEPTH = 2,
    localparam int unsigned RAM_WORDS   = (DEPTH > STAGE_DEPTH) ? DEPTH - STAGE_DEPTH : 1,
    localparam int unsigned RAM_DEPTH   = 2 ** $clog2(RAM_WORDS),
    localparam int unsigned PTR_W       = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1,
    localparam int unsigned COUNT_W     = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic [  WIDTH-1:0] in_data_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic [  WIDTH-1:0] out_data_o,
    output logic [COUNT_W-1:0] count_o
);

  logic [WIDTH-1:0] head_q;
  logic [WIDTH-1:0] next_q;
  logic [1:0] stage_count_q;
  logic head_valid_q;
  logic read_pending_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] ram_count_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;
  logic [1:0] kept;
  logic stage_room;
  logic ram_empty;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [WIDTH-1:0] ram_rdata;
  logic [WIDTH-1:0] first_data;
  logic head_load;
  logic [WIDTH-1:0] head_data;
  logic next_load;
  logic [WIDTH-1:0] next_data;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign in_ready_o = (count_q != COUNT_W'(DEPTH));
  // The valid has its own flop, so both outputs come straight from registers
  assign out_valid_o = head_valid_q;
  assign out_data_o = head_q;
  assign count_o = count_q;

  // Routing of this cycle
  assign kept = stage_count_q - 2'(pop);
  assign stage_room = (kept + 2'(read_pending_q)) < 2'(STAGE_DEPTH);
  assign ram_empty = (ram_count_q == '0);
  assign bypass = push && ram_empty && stage_room;
  assign ram_write = push && !bypass;
  assign ram_read = !ram_empty && stage_room;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(RAM_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // The RAM is rounded up to a power of two, so that no read address can
  // pass the end of a flop array; words past RAM_WORDS are never used
  if (DEPTH > STAGE_DEPTH) begin : g_ram
    ssn_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (ram_read),
        .raddr_i(read_ptr_q),
        .rdata_o(ram_rdata),
        .we_i   (ram_write),
        .waddr_i(write_ptr_q),
        .wdata_i(in_data_i)
    );
  end else begin : g_no_ram
    // Two entries or fewer never leave the stage
    assign ram_rdata = '0;
  end

  // Output stage. Entries arrive in order: those kept after the pop, then the
  // RAM word read last cycle, then the bypassed push.
  assign first_data = read_pending_q ? ram_rdata : in_data_i;

  always_comb begin
    if (kept != '0) begin
      head_load = pop;
      head_data = next_q;
    end else begin
      head_load = read_pending_q || bypass;
      head_data = first_data;
    end

    next_load = 1'b0;
    next_data = in_data_i;
    if (kept == 2'd1) begin
      next_load = read_pending_q || bypass;
      next_data = first_data;
    end else if (kept == 2'd0) begin
      next_load = read_pending_q && bypass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= head_data;
    end
    if (next_load) begin
      next_q <= next_data;
    end
  end

  // Counts and pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_count_q <= '0;
      head_valid_q <= 1'b0;
      read_pending_q <= 1'b0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      ram_count_q <= '0;
      count_q <= '0;
    end else begin
      stage_count_q  <= kept + 2'(read_pending_q) + 2'(bypass);
      head_valid_q   <= (kept + 2'(read_pending_q) + 2'(bypass)) != '0;
      read_pending_q <= ram_read;
      if (ram_write) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (ram_read) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (ram_write != ram_read) begin
        ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

endmodule
