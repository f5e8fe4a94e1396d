// One lane of the layered offset min-sum: old check message, Q, the running
// min search over a layer's edges, and the APP update on the write side.
// A check word holds min1, min2, the position of min1, the sign product and
// the sign of Q on every edge of the layer.
module ssn_ldpc_cnu
  import ssn_ldpc_pkg::*;
#(
    parameter  int unsigned LLR_W   = 6,
    localparam int unsigned APP_W   = app_width(LLR_W),
    localparam int unsigned MAG_W   = dec_width(LLR_W),
    localparam int unsigned POS_W   = 4,
    localparam int unsigned DEGREE  = 10,
    localparam int unsigned CHECK_W = DEGREE + 1 + POS_W + 2 * MAG_W
) (
    input logic clk_i,

    // Old check word of the layer being read
    input logic               old_load_i,
    input logic [CHECK_W-1:0] old_word_i,

    // Read stage 2: old check message of this edge
    input logic             rd2_valid_i,
    input logic [POS_W-1:0] rd2_pos_i,
    input logic             rd2_first_iter_i,

    // Read stage 3: Q from the rotated APP value
    input logic             rd3_valid_i,
    input logic [APP_W-1:0] rd3_app_i,

    // Read stage 4: min search
    input  logic               rd4_valid_i,
    input  logic               rd4_first_i,
    input  logic               rd4_last_i,
    input  logic [  POS_W-1:0] rd4_pos_i,
    output logic [  APP_W-1:0] rd4_q_o,
    output logic [  APP_W-1:0] rd4_app_o,
    output logic [CHECK_W-1:0] new_word_o,

    // Write stage 1: new APP value
    input  logic             wr1_valid_i,
    input  logic [POS_W-1:0] wr1_pos_i,
    input  logic             wr1_frozen_i,
    input  logic [APP_W-1:0] wr1_q_i,
    input  logic [APP_W-1:0] wr1_app_i,
    output logic [APP_W-1:0] wr2_app_o,
    output logic             wr2_hard_new_o,
    output logic             wr2_hard_old_o
);

  localparam logic [MAG_W-1:0] MAG_TOP = {MAG_W{1'b1}};
  localparam logic [MAG_W-1:0] OFFSET = MAG_W'(dec_offset(LLR_W));
  localparam logic signed [APP_W:0] APP_MAX = (APP_W + 1)'(2 ** (APP_W - 1) - 1);
  localparam logic signed [APP_W:0] APP_MIN = -APP_MAX;

  typedef struct packed {
    logic [DEGREE-1:0] signs;
    logic              product;
    logic [POS_W-1:0]  index;
    logic [MAG_W-1:0]  min2;
    logic [MAG_W-1:0]  min1;
  } check_t;

  typedef struct packed {
    logic             product;
    logic [POS_W-1:0] index;
    logic [MAG_W-1:0] min2;
    logic [MAG_W-1:0] min1;
  } result_t;

  check_t old_q;
  check_t run_q;
  result_t result_q;
  check_t run_next;
  logic [2**POS_W-1:0] old_signs;
  logic [MAG_W-1:0] r_old_mag_q;
  logic r_old_neg_q;
  logic r_old_neg;
  logic [MAG_W-1:0] r_old_mag;
  logic [MAG_W-1:0] r_old_pick;
  logic signed [APP_W-1:0] q_q;
  logic signed [APP_W-1:0] app_q;
  logic signed [APP_W:0] q_wide;
  logic [APP_W-1:0] q_abs;
  logic [MAG_W-1:0] q_mag;
  logic q_neg;
  logic [MAG_W-1:0] r_new_min1;
  logic [MAG_W-1:0] r_new_min2;
  logic [MAG_W-1:0] r_new_mag;
  logic r_new_neg;
  logic signed [APP_W-1:0] app_up;
  logic signed [APP_W-1:0] app_down;
  logic signed [APP_W-1:0] app_new;

  function automatic logic signed [APP_W-1:0] saturate(logic signed [APP_W:0] value);
    if (value > APP_MAX) begin
      return $signed(APP_MAX[APP_W-1:0]);
    end
    if (value < APP_MIN) begin
      return $signed(APP_MIN[APP_W-1:0]);
    end
    return $signed(value[APP_W-1:0]);
  endfunction

  function automatic logic [MAG_W-1:0] offset(logic [MAG_W-1:0] magnitude);
    return (magnitude < OFFSET) ? '0 : magnitude - OFFSET;
  endfunction

  always_ff @(posedge clk_i) begin
    if (old_load_i) begin
      old_q <= check_t'(old_word_i);
    end
  end

  // Old check message, zero in the first iteration
  assign old_signs  = {{(2 ** POS_W - DEGREE) {1'b0}}, old_q.signs};
  assign r_old_pick = (rd2_pos_i == old_q.index) ? old_q.min2 : old_q.min1;
  assign r_old_mag  = rd2_first_iter_i ? '0 : offset(r_old_pick);

  // The sign is cleared with the magnitude, although A - 0 needs no sign,
  // because the first iteration reads check words never written since reset
  // and an unknown sign makes the adder unknown in a gate-level run
  assign r_old_neg  = !rd2_first_iter_i && (old_q.product ^ old_signs[rd2_pos_i]);

  always_ff @(posedge clk_i) begin
    if (rd2_valid_i) begin
      r_old_mag_q <= r_old_mag;
      r_old_neg_q <= r_old_neg;
    end
  end

  // Q = A - R_old
  always_comb begin
    if (r_old_neg_q) begin
      q_wide = $signed({rd3_app_i[APP_W-1], rd3_app_i}) + $signed((APP_W + 1)'(r_old_mag_q));
    end else begin
      q_wide = $signed({rd3_app_i[APP_W-1], rd3_app_i}) - $signed((APP_W + 1)'(r_old_mag_q));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd3_valid_i) begin
      q_q   <= saturate(q_wide);
      app_q <= $signed(rd3_app_i);
    end
  end

  assign rd4_q_o = $unsigned(q_q);
  assign rd4_app_o = $unsigned(app_q);

  // Min search
  assign q_neg = q_q[APP_W-1];
  assign q_abs = q_neg ? $unsigned(-q_q) : $unsigned(q_q);
  assign q_mag = (q_abs > APP_W'(MAG_TOP)) ? MAG_TOP : q_abs[MAG_W-1:0];

  always_comb begin
    run_next = run_q;
    if (rd4_first_i) begin
      run_next.min1 = q_mag;
      run_next.min2 = MAG_TOP;
      run_next.index = rd4_pos_i;
      run_next.product = q_neg;
    end else begin
      if (q_mag < run_q.min1) begin
        run_next.min2  = run_q.min1;
        run_next.min1  = q_mag;
        run_next.index = rd4_pos_i;
      end else if (q_mag < run_q.min2) begin
        run_next.min2 = q_mag;
      end
      run_next.product = run_q.product ^ q_neg;
    end
    run_next.signs[rd4_pos_i] = q_neg;
  end

  always_ff @(posedge clk_i) begin
    if (rd4_valid_i) begin
      run_q <= run_next;
    end
    if (rd4_valid_i && rd4_last_i) begin
      result_q <= '{run_next.product, run_next.index, run_next.min2, run_next.min1};
    end
  end

  // The running signs still hold this layer's edges in the cycle after its
  // last edge, which is when the check word is written
  assign new_word_o = {run_q.signs, result_q.product, result_q.index, result_q.min2, result_q.min1};

  // A = Q + R_new, or the old value for a frozen codeword. Q, its position
  // and its sign come late from the Q memory, so both offsets are taken from
  // the result registers and both sums are formed before the sign picks one.
  assign r_new_min1 = offset(result_q.min1);
  assign r_new_min2 = offset(result_q.min2);
  assign r_new_mag = (wr1_pos_i == result_q.index) ? r_new_min2 : r_new_min1;
  assign r_new_neg = result_q.product ^ wr1_q_i[APP_W-1];

  assign app_up = saturate($signed({wr1_q_i[APP_W-1], wr1_q_i}) + $signed((APP_W + 1)'(r_new_mag)));
  assign app_down = saturate(
      $signed({wr1_q_i[APP_W-1], wr1_q_i}) - $signed((APP_W + 1)'(r_new_mag))
  );
  assign app_new = r_new_neg ? app_down : app_up;

  always_ff @(posedge clk_i) begin
    if (wr1_valid_i) begin
      wr2_app_o <= wr1_frozen_i ? wr1_app_i : $unsigned(app_new);
      wr2_hard_new_o <= app_new[APP_W-1];
      wr2_hard_old_o <= wr1_app_i[APP_W-1];
    end
  end

endmodule
