// Static descriptor checks, four stages from a post to its verdict. The size
// rule ncw·E/Qm <= nsym·ndata is checked as ncw·E <= nsym·ndata·Qm, which
// needs no divider. ncw·E takes the two stages of the shared multiplier,
// beside them stage 1 forms nsym·ndata and stage 2 the right-hand side, and
// stage 3 compares. The soft-buffer range runs beside them. The staging
// registers hold still while the check runs because the write channel is
// busy with the post.
module ssn_ctl_check
  import ssn_pkg::*;
#(
    parameter int unsigned NANT         = 2,
    parameter int unsigned LANES        = 384,
    parameter int unsigned SOFT_ENTRIES = 8
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      start_i,
    input  ssn_desc_t desc_i,
    output logic      done_o,
    output logic      ok_o
);

  localparam int unsigned LHS_W = NCW_W + E_W;
  localparam int unsigned DATA_W = SYM_W + CARRIER_W;
  localparam int unsigned RHS_W = DATA_W + 3;
  localparam int unsigned EMIN_W = E_W;
  localparam logic [NANT_MAX-1:0] ANT_MASK = NANT_MAX'((1 << NANT) - 1);
  localparam int unsigned LANES_CODE = (LANES >= 384) ? 3 : (LANES >= 192) ? 2 : (LANES >= 96) ? 1 : 0;
  localparam int unsigned ROOM_W = SBUF_W + 2;

  logic [2:0] valid_q;
  logic fields_s1_q;
  logic fields_s2_q;
  logic [LHS_W-1:0] lhs_s2;
  logic [DATA_W-1:0] data_s1_q;
  qam_e qam_s1_q;
  logic [RHS_W-1:0] rhs_s2_q;
  logic ok_s3_q;
  logic soft_on_s1_q;
  logic [ROOM_W-1:0] room_s1_q;
  logic [1:0] group_shift_s1_q;
  logic [NCW_W-1:0] ncw_s1_q;
  logic soft_fit_s2_q;

  // Residue mod 3 by summing base-4 digits, since 4 = 1 mod 3
  function automatic logic mult_of_3(logic [E_W-1:0] value);
    logic [15:0] padded;
    logic [ 4:0] sum;
    logic [ 2:0] fold;
    padded = 16'(value);
    sum = '0;
    for (int i = 0; i < 8; i++) begin
      sum = sum + 5'(padded[2*i+:2]);
    end
    fold = 3'(sum[1:0]) + 3'(sum[3:2]) + 3'(sum[4]);
    return (fold == 3'd0) || (fold == 3'd3) || (fold == 3'd6);
  endfunction

  // Smallest E: (kb + 2)·Z
  function automatic logic [EMIN_W-1:0] e_min(logic [KB_W-1:0] kb, lift_e z);
    logic [EMIN_W-1:0] base;
    case (kb)
      4'd6:    base = EMIN_W'(8 * Z_MIN);
      4'd8:    base = EMIN_W'(10 * Z_MIN);
      4'd9:    base = EMIN_W'(11 * Z_MIN);
      default: base = EMIN_W'(12 * Z_MIN);
    endcase
    return base << z;
  endfunction

  function automatic logic e_multiple(logic [E_W-1:0] e, qam_e qam);
    case (qam)
      QAM_4:   return !e[0];
      QAM_16:  return e[1:0] == 2'b00;
      QAM_64:  return !e[0] && mult_of_3(e);
      QAM_256: return e[2:0] == 3'b000;
      default: return 1'b0;
    endcase
  endfunction

  // Slot, window start and coefficient set take any value
  wire [SLOT_W+SET_W-1:0] unused_desc;
  assign unused_desc = {desc_i.slot, desc_i.coef};

  logic soft_on;
  assign soft_on = (desc_i.soft_mode == SOFT_STORE) || (desc_i.soft_mode == SOFT_COMBINE);

  logic fields_ok;
  always_comb begin
    fields_ok = 1'b1;
    if (desc_i.win == '0) fields_ok = 1'b0;
    if (desc_i.nsym < SYM_W'(NSYM_MIN)) fields_ok = 1'b0;
    if (desc_i.ant == '0 || (desc_i.ant & ~ANT_MASK) != '0) fields_ok = 1'b0;
    if (desc_i.cp == CP_RSVD) fields_ok = 1'b0;
    if (32'(desc_i.z) > LANES_CODE) fields_ok = 1'b0;
    if (!(desc_i.kb inside {4'd6, 4'd8, 4'd9, 4'd10})) fields_ok = 1'b0;
    if (desc_i.e < e_min(desc_i.kb, desc_i.z)) fields_ok = 1'b0;
    if (desc_i.e > E_W'(E_MAX)) fields_ok = 1'b0;
    if (!e_multiple(desc_i.e, desc_i.qam)) fields_ok = 1'b0;
    if (desc_i.iters == '0 || desc_i.iters > ITER_W'(ITER_MAX)) fields_ok = 1'b0;
    if (desc_i.ncw == '0) fields_ok = 1'b0;
    if (desc_i.soft_mode == SOFT_RSVD) fields_ok = 1'b0;
    if (soft_on && SOFT_ENTRIES == 0) fields_ok = 1'b0;
  end

  // Soft range: sbuf + ceil(ncw/G) <= SOFT_ENTRIES holds exactly when
  // ncw <= (SOFT_ENTRIES - sbuf)·G, and G = LANES/Z is a power of two, so
  // stage 1 takes the room left above sbuf and stage 2 shifts and compares.
  // A room below zero shows in its top bit.
  logic [ROOM_W-1:0] room;
  logic [ NCW_W-1:0] limit_s1;
  assign room = ROOM_W'(SOFT_ENTRIES) - ROOM_W'(desc_i.sbuf);
  assign limit_s1 = NCW_W'(room_s1_q[ROOM_W-2:0]) << group_shift_s1_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      soft_on_s1_q     <= soft_on;
      room_s1_q        <= room;
      group_shift_s1_q <= 2'(LANES_CODE) - 2'(desc_i.z);
      ncw_s1_q         <= desc_i.ncw;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      soft_fit_s2_q <= !soft_on_s1_q || (!room_s1_q[ROOM_W-1] && (ncw_s1_q <= limit_s1));
    end
  end

  // Stages 1 and 2: ncw·E
  ssn_mul #(
      .A_W     (NCW_W),
      .B_W     (E_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_lhs (
      .clk_i(clk_i),
      .en_i (start_i || valid_q[0]),
      .a_i  (desc_i.ncw),
      .b_i  (desc_i.e),
      .p_o  (lhs_s2)
  );

  // Stage 1: nsym·ndata (770 = 512 + 256 + 2, 385 is half of it)
  logic [DATA_W-1:0] data_1024;
  assign data_1024 = (DATA_W'(desc_i.nsym) << 9) + (DATA_W'(desc_i.nsym) << 8) +
      (DATA_W'(desc_i.nsym) << 1);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      fields_s1_q <= fields_ok;
      data_s1_q   <= (desc_i.nfft == NFFT_1024) ? data_1024 : (data_1024 >> 1);
      qam_s1_q    <= desc_i.qam;
    end
  end

  // Stage 2: times Qm
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      fields_s2_q <= fields_s1_q;
      case (qam_s1_q)
        QAM_4:   rhs_s2_q <= RHS_W'(data_s1_q) << 1;
        QAM_16:  rhs_s2_q <= RHS_W'(data_s1_q) << 2;
        QAM_64:  rhs_s2_q <= (RHS_W'(data_s1_q) << 2) + (RHS_W'(data_s1_q) << 1);
        QAM_256: rhs_s2_q <= RHS_W'(data_s1_q) << 3;
        default: rhs_s2_q <= '0;
      endcase
    end
  end

  // Stage 3: compare
  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      ok_s3_q <= fields_s2_q && soft_fit_s2_q && (lhs_s2 <= LHS_W'(rhs_s2_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], start_i};
    end
  end

  assign done_o = valid_q[2];
  assign ok_o   = ok_s3_q;

endmodule
