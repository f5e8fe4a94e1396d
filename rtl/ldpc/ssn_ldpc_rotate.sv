// Modulo-Z rotator over LANES lanes, out[r] = in[(r + shift) mod Z] within
// every Z-lane slice, so each codeword of a group turns in its own slice.
// Shift bits 4:0 are applied in the first stage and bits 8:5 in the second,
// each followed by a register.
module ssn_ldpc_rotate
  import ssn_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned SHIFT_W = 9,
    localparam int unsigned LOW_BITS = 5
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  lift_e                   z_i,
    input  logic  [    SHIFT_W-1:0] shift_i,
    input  logic  [LANES*WIDTH-1:0] data_i,
    output logic                    valid_o,
    output logic  [LANES*WIDTH-1:0] data_o
);

  // Source lane of lane r after a rotation by amount within slices of size z
  function automatic int unsigned source_lane(int unsigned r, int unsigned z, int unsigned amount);
    int unsigned base;
    int unsigned offset;
    if (z > LANES) begin
      return r;
    end
    base   = (r / z) * z;
    offset = (r - base + (amount % z)) % z;
    return base + offset;
  endfunction

  function automatic int unsigned lift_of(int unsigned index);
    return Z_MIN << index;
  endfunction

  logic [LANES-1:0][WIDTH-1:0] low_out;
  logic [LANES-1:0][WIDTH-1:0] high_out;
  logic [LANES-1:0][WIDTH-1:0] low_q;
  logic [SHIFT_W-LOW_BITS-1:0] high_shift_q;
  lift_e z_q;
  logic low_valid_q;
  logic high_valid_q;

  // Every level rotates by one power of two when its shift bit is set
  for (genvar b = 0; b < SHIFT_W; b++) begin : g_level
    localparam int unsigned AMOUNT = 1 << b;
    logic [LANES-1:0][WIDTH-1:0] level_in;
    logic [LANES-1:0][WIDTH-1:0] level_out;
    logic level_bit;
    lift_e level_z;

    if (b == 0) begin : g_first
      for (genvar r = 0; r < LANES; r++) begin : g_lane_in
        assign level_in[r] = data_i[r*WIDTH+:WIDTH];
      end
    end else if (b == LOW_BITS) begin : g_second
      assign level_in = low_q;
    end else begin : g_next
      assign level_in = g_level[b-1].level_out;
    end

    if (b < LOW_BITS) begin : g_low
      assign level_bit = shift_i[b];
      assign level_z   = z_i;
    end else begin : g_high
      assign level_bit = high_shift_q[b-LOW_BITS];
      assign level_z   = z_q;
    end

    for (genvar r = 0; r < LANES; r++) begin : g_lane
      localparam int unsigned S0 = source_lane(r, lift_of(0), AMOUNT);
      localparam int unsigned S1 = source_lane(r, lift_of(1), AMOUNT);
      localparam int unsigned S2 = source_lane(r, lift_of(2), AMOUNT);
      localparam int unsigned S3 = source_lane(r, lift_of(3), AMOUNT);
      logic [WIDTH-1:0] rotated;
      always_comb begin
        unique case (level_z)
          LIFT_48:  rotated = level_in[S0];
          LIFT_96:  rotated = level_in[S1];
          LIFT_192: rotated = level_in[S2];
          LIFT_384: rotated = level_in[S3];
        endcase
      end
      assign level_out[r] = level_bit ? rotated : level_in[r];
    end
  end

  assign low_out  = g_level[LOW_BITS-1].level_out;
  assign high_out = g_level[SHIFT_W-1].level_out;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      low_q <= low_out;
      high_shift_q <= shift_i[SHIFT_W-1:LOW_BITS];
    end
  end

  always_ff @(posedge clk_i) begin
    if (low_valid_q) begin
      for (int unsigned r = 0; r < LANES; r++) begin
        data_o[r*WIDTH+:WIDTH] <= high_out[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
      high_valid_q <= 1'b0;
      z_q <= LIFT_48;
    end else begin
      low_valid_q  <= valid_i;
      high_valid_q <= low_valid_q;
      if (valid_i) begin
        z_q <= z_i;
      end
    end
  end

  assign valid_o = high_valid_q;

endmodule
