// One ssn_fifo_ram beside an ssn_fifo of the same size, under the same random
// source and sink, against a queue model
module tb_fifo_ram_case #(
    parameter  int unsigned WIDTH   = 16,
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned BEATS   = 2000,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned checks_o,
    output int unsigned errors_o,
    output logic        done_o
);

  localparam int unsigned WORDS = (WIDTH + 31) / 32;

  logic in_valid;
  logic [WIDTH-1:0] in_data;
  logic out_ready;
  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic ref_in_ready;
  logic ref_out_valid;
  logic [WIDTH-1:0] ref_out_data;
  logic [COUNT_W-1:0] ref_count;

  ssn_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  ssn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ref (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (ref_in_ready),
      .in_data_i  (in_data),
      .out_valid_o(ref_out_valid),
      .out_ready_i(out_ready),
      .out_data_o (ref_out_data),
      .count_o    (ref_count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [32*WORDS-1:0] word;
    for (int i = 0; i < WORDS; i++) word[32*i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  logic [WIDTH-1:0] model[$];
  int unsigned sent = 0;
  int unsigned received = 0;
  int unsigned phase_len;
  int unsigned source_pct;
  int unsigned sink_pct;

  task automatic check(bit ok, string what);
    checks_o++;
    if (!ok) begin
      errors_o++;
      if (errors_o <= 10) $error("FIFO %0dx%0d: %s", DEPTH, WIDTH, what);
    end
  endtask

  // Traffic in phases: fill, drain, full rate both sides, random mix
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      in_valid  <= 1'b0;
      in_data   <= '0;
      out_ready <= 1'b0;
    end else begin
      if (phase_len == 0) begin
        phase_len = $urandom_range(5, 60);
        case ($urandom_range(
            0, 3
        ))
          0: begin
            source_pct = 100;
            sink_pct   = 10;
          end
          1: begin
            source_pct = 10;
            sink_pct   = 100;
          end
          2: begin
            source_pct = 100;
            sink_pct   = 100;
          end
          default: begin
            source_pct = $urandom_range(20, 90);
            sink_pct   = $urandom_range(20, 90);
          end
        endcase
      end
      phase_len--;
      if (!in_valid && sent < BEATS && $urandom_range(1, 100) <= source_pct) begin
        in_valid <= 1'b1;
        in_data  <= random_word();
      end
      out_ready <= ($urandom_range(1, 100) <= sink_pct);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      check(in_ready == ref_in_ready, $sformatf("in_ready %0b, ssn_fifo %0b", in_ready, ref_in_ready
            ));
      check(out_valid == ref_out_valid, $sformatf(
            "out_valid %0b, ssn_fifo %0b", out_valid, ref_out_valid));
      check(count == ref_count, $sformatf("count %0d, ssn_fifo %0d", count, ref_count));
      check(32'(count) == model.size(), $sformatf("count %0d, model %0d", count, model.size()));
      if (out_valid && out_ready) begin
        check(model.size() != 0, "beat out of an empty FIFO");
        if (model.size() != 0) begin
          check(out_data == model[0], $sformatf(
                "beat %0d is %h, expected %h", received, out_data, model[0]));
          void'(model.pop_front());
        end
        received++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        sent++;
        in_valid <= 1'b0;
      end
    end
  end

  assign done_o = (received == BEATS);

  initial begin
    checks_o  = 0;
    errors_o  = 0;
    phase_len = 0;
  end

endmodule
