// One ssn_mul under random operands, corner operands and random enable stalls,
// against the plain product of the operands of each enabled edge
module tb_mul_case #(
    parameter  int unsigned A_W        = 16,
    parameter  int unsigned B_W        = 16,
    parameter  bit          A_SIGNED   = 1'b1,
    parameter  bit          B_SIGNED   = 1'b1,
    parameter  int unsigned B_LO_W     = B_W / 2,
    // Every operand pair once instead of random ones
    parameter  bit          EXHAUSTIVE = 1'b0,
    parameter  int unsigned BEATS      = 4000,
    localparam int unsigned P_W        = A_W + B_W
) (
    input  logic        clk_i,
    output int unsigned checks_o,
    output int unsigned errors_o,
    output logic        done_o
);

  localparam int unsigned CORNERS = 5;
  localparam longint unsigned PAIRS = 64'(1) << (A_W + B_W);

  logic en;
  logic [A_W-1:0] a;
  logic [B_W-1:0] b;
  logic [P_W-1:0] p;

  ssn_mul #(
      .A_W     (A_W),
      .B_W     (B_W),
      .A_SIGNED(A_SIGNED),
      .B_SIGNED(B_SIGNED),
      .B_LO_W  (B_LO_W)
  ) u_dut (
      .clk_i(clk_i),
      .en_i (en),
      .a_i  (a),
      .b_i  (b),
      .p_o  (p)
  );

  // Reference product
  function automatic longint value_of(longint unsigned bits, int unsigned width, bit is_signed);
    if (is_signed && bits[width-1]) return longint'(bits) - (longint'(1) << width);
    return longint'(bits);
  endfunction

  function automatic logic [P_W-1:0] product(logic [A_W-1:0] a_bits, logic [B_W-1:0] b_bits);
    longint a_value;
    longint b_value;
    longint full;
    a_value = value_of(64'(a_bits), A_W, A_SIGNED);
    b_value = value_of(64'(b_bits), B_W, B_SIGNED);
    full = a_value * b_value;
    return full[P_W-1:0];
  endfunction

  // Operands: most negative, most positive, zero, one and minus one
  function automatic longint unsigned corner(int unsigned index, int unsigned width, bit is_signed);
    longint unsigned ones;
    ones = (64'(1) << width) - 1;
    case (index)
      0: return is_signed ? 64'(1) << (width - 1) : 64'(0);
      1: return is_signed ? ones >> 1 : ones;
      2: return 64'(0);
      3: return 64'(1);
      default: return ones;
    endcase
  endfunction

  function automatic longint unsigned random_bits(int unsigned width);
    longint unsigned bits;
    bits = {$urandom, $urandom};
    return bits & ((64'(1) << width) - 1);
  endfunction

  function automatic logic [A_W-1:0] pick_a();
    if ($urandom_range(0, 3) == 0)
      return A_W'(corner($urandom_range(0, CORNERS - 1), A_W, A_SIGNED));
    return A_W'(random_bits(A_W));
  endfunction

  function automatic logic [B_W-1:0] pick_b();
    if ($urandom_range(0, 3) == 0)
      return B_W'(corner($urandom_range(0, CORNERS - 1), B_W, B_SIGNED));
    return B_W'(random_bits(B_W));
  endfunction

  task automatic check(bit ok, string what);
    checks_o++;
    if (!ok) begin
      errors_o++;
      if (errors_o <= 10) $error("ssn_mul %0dx%0d: %s", A_W, B_W, what);
    end
  endtask

  // Model of the two stages, moved on the enabled edges
  logic [A_W-1:0] stage_a[2];
  logic [B_W-1:0] stage_b[2];
  int unsigned enabled_edges = 0;

  always @(posedge clk_i) begin
    if (en) begin
      stage_a[1] = stage_a[0];
      stage_b[1] = stage_b[0];
      stage_a[0] = a;
      stage_b[0] = b;
      enabled_edges++;
    end
  end

  // Stimulus and check between the edges
  longint unsigned sent = 0;
  longint unsigned total;
  int unsigned phase_len = 0;
  int unsigned enable_pct = 100;
  logic [P_W-1:0] expected;

  assign total = EXHAUSTIVE ? PAIRS : 64'(CORNERS * CORNERS + BEATS);

  always @(negedge clk_i) begin
    if (enabled_edges >= 2) begin
      expected = product(stage_a[1], stage_b[1]);
      check(p === expected, $sformatf(
            "%0d * %0d gave %h, expected %h",
            value_of(
                64'(stage_a[1]), A_W, A_SIGNED
            ),
            value_of(
                64'(stage_b[1]), B_W, B_SIGNED
            ),
            p,
            expected
            ));
    end

    // Stalls in phases: none, short gaps, long gaps
    if (phase_len == 0) begin
      phase_len = $urandom_range(4, 40);
      case ($urandom_range(
          0, 3
      ))
        0: enable_pct = 100;
        1: enable_pct = 70;
        2: enable_pct = 15;
        default: enable_pct = $urandom_range(30, 95);
      endcase
    end
    phase_len--;

    // A stalled cycle carries junk operands, which must not reach the product
    if (sent < total + 2 && $urandom_range(1, 100) <= enable_pct) begin
      en = 1'b1;
      if (sent >= total) begin
        a = pick_a();
        b = pick_b();
      end else if (EXHAUSTIVE) begin
        {a, b} = (A_W + B_W)'(sent);
      end else if (sent < CORNERS * CORNERS) begin
        a = A_W'(corner(32'(sent) / CORNERS, A_W, A_SIGNED));
        b = B_W'(corner(32'(sent) % CORNERS, B_W, B_SIGNED));
      end else begin
        a = pick_a();
        b = pick_b();
      end
      sent++;
    end else begin
      en = 1'b0;
      a  = A_W'(random_bits(A_W));
      b  = B_W'(random_bits(B_W));
    end
  end

  assign done_o = (enabled_edges >= total + 2);

  initial begin
    checks_o = 0;
    errors_o = 0;
    en = 1'b0;
    a = '0;
    b = '0;
  end

endmodule
