// Demapper widths and internal formats
package ssn_demap_pkg;

  import ssn_pkg::*;

  localparam int unsigned X_FRAC = 12;
  localparam int unsigned INV_A_W = 16;
  localparam int unsigned XP_W = 20;
  localparam int unsigned XP_FRAC = 12;
  localparam int unsigned MANT_W = 16;
  localparam int unsigned RECIP_W = 17;
  localparam int unsigned TERM_W = 5;
  localparam int unsigned DIM_BITS = 4;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned WEIGHT_W = 12;
  localparam int unsigned Y_W = XP_W + WEIGHT_W + 1;
  localparam int unsigned V_W = Y_W + 1;
  localparam int unsigned P_W = V_W + TERM_W;
  localparam int unsigned CSI_EXP_W = 4;
  localparam int unsigned CSI_MANT_W = 12;
  localparam int unsigned G_W = CSI_MANT_W + MANT_W;
  localparam int unsigned SETUP_CYCLES = 11;

  // 1/A in U4.12 and A^2 as mantissa and negative exponent, per QAM order
  localparam logic [INV_A_W-1:0] INV_A[4] = '{16'd5793, 16'd12953, 16'd26545, 16'd53405};
  localparam logic [MANT_W-1:0] A2_MANT[4] = '{16'd32768, 16'd52429, 16'd49932, 16'd49345};
  localparam logic [EXP_W-1:0] A2_EXP[4] = '{8'd16, 8'd19, 8'd21, 8'd23};

  typedef struct packed {
    beat_e            kind;
    logic [SYM_W-1:0] sym;
    logic             last;
    logic [1:0]       count;
    qam_e             qam;
  } demap_ctl_t;

endpackage
