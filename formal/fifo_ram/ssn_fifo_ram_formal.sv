// Proof harness: handoff of ssn_fifo_ram against a count and one marked entry
module ssn_fifo_ram_formal #(
    parameter  int unsigned WIDTH   = 3,
    parameter  int unsigned DEPTH   = 5,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             mark_i
);

  localparam int unsigned RAM_WORDS = (DEPTH > 2) ? DEPTH - 2 : 1;

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  ssn_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // Reference count
  logic push;
  logic pop;
  logic [COUNT_W-1:0] ref_count_q;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
    end else if (push != pop) begin
      ref_count_q <= push ? ref_count_q + 1'b1 : ref_count_q - 1'b1;
    end
  end

  // One marked entry at a time, chosen freely by the environment. It must
  // reach the head exactly when every entry ahead of it has left, unchanged.
  logic marked_q;
  logic [WIDTH-1:0] mark_data_q;
  logic [COUNT_W-1:0] ahead_q;
  logic mark;
  logic mark_leaves;

  assign mark = push && mark_i && !marked_q;
  assign mark_leaves = marked_q && pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= 1'b0;
      ahead_q  <= '0;
    end else if (mark) begin
      marked_q <= 1'b1;
      ahead_q  <= ref_count_q - COUNT_W'(pop);
    end else if (mark_leaves) begin
      marked_q <= 1'b0;
    end else if (marked_q && pop) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mark) begin
      mark_data_q <= in_data_i;
    end
  end

  // Output held while not taken
  logic stall_q;
  logic [WIDTH-1:0] stall_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= out_valid && !out_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    stall_data_q <= out_data;
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert (count == ref_count_q);
      assert (32'(ref_count_q) <= DEPTH);
      assert (out_valid == (ref_count_q != '0));
      assert (in_ready == (32'(ref_count_q) != DEPTH));
      assert (!marked_q || ahead_q < ref_count_q);
      assert (!marked_q || ahead_q != '0 || (out_valid && out_data == mark_data_q));
      assert (!stall_q || (out_valid && out_data == stall_data_q));

      // RAM side: no write into a full RAM, no read of an empty one, and
      // never both ports on one word
      assert (!u_dut.ram_write || 32'(u_dut.ram_count_q) < RAM_WORDS);
      assert (!u_dut.ram_read || u_dut.ram_count_q != '0);
      assert (!(u_dut.ram_write && u_dut.ram_read && u_dut.write_ptr_q == u_dut.read_ptr_q));
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (32'(ref_count_q) == DEPTH && pop);
      cover (push && pop && u_dut.ram_count_q != '0);
      cover (u_dut.read_pending_q && u_dut.bypass);
      cover (mark_leaves && 32'(ahead_q) == 0 && u_dut.read_ptr_q == '0 && u_dut.ram_read);
      cover (marked_q && 32'(ahead_q) == DEPTH - 1);
    end
  end

endmodule
