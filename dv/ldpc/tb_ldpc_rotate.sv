// ssn_ldpc_rotate against a lane-by-lane rotation: every shift of every lifting
// size that fits the lanes, then random sizes and shifts, with random gaps
module tb_ldpc_rotate #(
    parameter int unsigned LANES = 96,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned BEATS = 3000
);
  import ssn_pkg::*;

  localparam int unsigned SHIFT_W = 9;
  localparam int unsigned Z_MIN = 48;
  localparam int unsigned DATA_W = LANES * WIDTH;
  localparam int unsigned WORDS = (DATA_W + 31) / 32;
  // Lifting sizes 48 << index that fit the lanes
  localparam int unsigned SIZES = LANES >= 384 ? 4 : LANES >= 192 ? 3 : LANES >= 96 ? 2 : 1;

  logic clk = 0;
  always #5 clk = !clk;
  logic rst_n;

  // Log mark: the runner fails a unique or priority violation after this line
  initial begin
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    $display("FIRST RESET RELEASED");
  end

  logic valid_in;
  lift_e z;
  logic [SHIFT_W-1:0] shift;
  logic [DATA_W-1:0] data_in;
  logic valid_out;
  logic [DATA_W-1:0] data_out;

  ssn_ldpc_rotate #(
      .LANES(LANES),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid_in),
      .z_i    (z),
      .shift_i(shift),
      .data_i (data_in),
      .valid_o(valid_out),
      .data_o (data_out)
  );

  // Reference rotation, slice by slice
  function automatic logic [DATA_W-1:0] rotate(logic [DATA_W-1:0] data, int unsigned size,
                                               int unsigned amount);
    logic [DATA_W-1:0] result;
    int unsigned slice;
    int unsigned position;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      slice = lane / size;
      position = (lane % size + amount) % size;
      result[lane*WIDTH+:WIDTH] = data[(slice*size+position)*WIDTH+:WIDTH];
    end
    return result;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [32*WORDS-1:0] bits;
    for (int i = 0; i < WORDS; i++) bits[32*i+:32] = $urandom;
    return bits[DATA_W-1:0];
  endfunction

  // Shifts worth hitting often: 0, 1, Z-1 and the powers of two
  function automatic int unsigned pick_shift(int unsigned size);
    int unsigned power;
    case ($urandom_range(
        0, 7
    ))
      0: return 0;
      1: return 1;
      2: return size - 1;
      3: begin
        power = 1 << $urandom_range(0, $clog2(size) - 1);
        return power;
      end
      default: return $urandom_range(0, size - 1);
    endcase
  endfunction

  // Model of the two register stages
  logic expected_valid[2];
  logic [DATA_W-1:0] expected_data[2];
  int unsigned expected_size[2];
  int unsigned expected_shift[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid[0] = 1'b0;
      expected_valid[1] = 1'b0;
    end else begin
      expected_valid[1] = expected_valid[0];
      expected_data[1]  = expected_data[0];
      expected_size[1]  = expected_size[0];
      expected_shift[1] = expected_shift[0];
      expected_valid[0] = valid_in;
      expected_size[0]  = Z_MIN << int'(z);
      expected_shift[0] = int'(shift);
      expected_data[0]  = rotate(data_in, expected_size[0], expected_shift[0]);
    end
  end

  int unsigned checks = 0;
  int unsigned errors = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 10) $error("rotator at %0d lanes: %s", LANES, what);
    end
  endtask

  task automatic check_output();
    int unsigned wrong;
    int unsigned first;
    check(valid_out === expected_valid[1], $sformatf(
          "valid_o %b, expected %b", valid_out, expected_valid[1]));
    if (expected_valid[1]) begin
      wrong = 0;
      first = 0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (data_out[lane*WIDTH+:WIDTH] !== expected_data[1][lane*WIDTH+:WIDTH]) begin
          if (wrong == 0) first = lane;
          wrong++;
        end
      end
      check(wrong == 0, $sformatf(
            "Z %0d shift %0d: %0d lanes wrong, first lane %0d is %h, expected %h",
            expected_size[1],
            expected_shift[1],
            wrong,
            first,
            data_out[first*WIDTH+:WIDTH],
            expected_data[1][first*WIDTH+:WIDTH]
            ));
    end
  endtask

  // Every shift of every size in order, then random ones
  int unsigned sweep = 0;
  int unsigned sweep_total;
  int unsigned sent = 0;
  int unsigned gap_pct = 0;
  int unsigned phase_len = 0;
  int unsigned size_index;
  int unsigned sweep_shift;

  initial begin
    sweep_total = 0;
    for (int unsigned index = 0; index < SIZES; index++) sweep_total += Z_MIN << index;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      check_output();
    end

    if (phase_len == 0) begin
      phase_len = $urandom_range(4, 50);
      case ($urandom_range(
          0, 2
      ))
        0: gap_pct = 0;
        1: gap_pct = 50;
        default: gap_pct = $urandom_range(5, 90);
      endcase
    end
    phase_len--;

    // Junk on every input of an idle cycle
    if (!rst_n || sent == sweep_total + BEATS || $urandom_range(1, 100) <= gap_pct) begin
      valid_in = 1'b0;
      size_index = $urandom_range(0, SIZES - 1);
      z = lift_e'(size_index);
      shift = SHIFT_W'($urandom_range(0, (Z_MIN << size_index) - 1));
      data_in = random_data();
    end else begin
      valid_in = 1'b1;
      if (sent < sweep_total) begin
        size_index  = 0;
        sweep_shift = sent;
        while (sweep_shift >= (Z_MIN << size_index)) begin
          sweep_shift -= Z_MIN << size_index;
          size_index++;
        end
        z = lift_e'(size_index);
        shift = SHIFT_W'(sweep_shift);
      end else begin
        size_index = $urandom_range(0, SIZES - 1);
        z = lift_e'(size_index);
        shift = SHIFT_W'(pick_shift(Z_MIN << size_index));
      end
      data_in = random_data();
      sent++;
    end
  end

  initial begin
    valid_in = 1'b0;
    z = LIFT_48;
    shift = '0;
    data_in = '0;
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #1 rst_n = 1'b1;
    wait (sent == sweep_total + BEATS);
    repeat (4) @(posedge clk);
    if (errors == 0 && checks > sweep_total + BEATS) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d of %0d checks failed)", errors, checks);
    end
    $finish;
  end

  initial begin
    #(10 * 20 * (BEATS + 800));
    $display("TEST FAILED (watchdog)");
    $fatal(1, "watchdog");
  end

endmodule
