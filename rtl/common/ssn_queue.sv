// Valid/ready queue of DEPTH beats in flops whose ready, valid and data all
// come straight from flops. The oldest beat sits in a head register and the
// others in a ring behind it; a beat goes straight to the head when the ring
// is empty, so a beat pushed into an empty queue shows in the next cycle and
// a pop every cycle leaves no bubble. Ready stays low until the first clock
// edge after reset, so no beat is taken while the unit is in reset.
module ssn_queue #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned RING    = (DEPTH > 1) ? DEPTH - 1 : 1,
    localparam int unsigned PTR_W   = (RING > 1) ? $clog2(RING) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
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

  logic [  WIDTH-1:0] head_q;
  logic               head_valid_q;
  logic [  WIDTH-1:0] ring_q       [RING];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic               ready_q;
  logic               push;
  logic               pop;
  logic               ring_empty;
  logic               head_from_in;
  logic               head_from_ring;
  logic               ring_write;

  assign in_ready_o = ready_q;
  assign out_valid_o = head_valid_q;
  assign out_data_o = head_q;
  assign count_o = count_q;

  // Head from the input only while the ring is empty, which keeps the order
  assign push = in_valid_i && ready_q;
  assign pop = head_valid_q && out_ready_i;
  assign ring_empty = (count_q <= COUNT_W'(1));
  assign head_from_in = push && ring_empty && (!head_valid_q || out_ready_i);
  assign head_from_ring = pop && !ring_empty;
  assign ring_write = push && !head_from_in;
  assign count_next = count_q + COUNT_W'(push) - COUNT_W'(pop);

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(RING - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (head_from_in) begin
      head_q <= in_data_i;
    end else if (head_from_ring) begin
      head_q <= ring_q[read_ptr_q];
    end
    if (ring_write) begin
      ring_q[write_ptr_q] <= in_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      if (head_from_in || head_from_ring) begin
        head_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        head_valid_q <= 1'b0;
      end
      if (ring_write) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (head_from_ring) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      count_q <= count_next;
      ready_q <= (count_next != COUNT_W'(DEPTH));
    end
  end

endmodule
