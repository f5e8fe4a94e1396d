// Equalizer widths and internal beat formats
package ssn_eq_pkg;

  import ssn_pkg::*;

  // Datapath widths
  localparam int unsigned PH_W = 22;
  localparam int unsigned IDX_W = 11;
  localparam int unsigned TRIG_W = 16;
  localparam int unsigned BIN_W = 11;
  localparam int unsigned YR_W = 17;
  localparam int unsigned NUM_W = 36;
  localparam int unsigned DEN_W = 34;
  localparam int unsigned LZC_W = 6;
  localparam int unsigned MANT_W = 16;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned Q_W = 19;
  localparam int unsigned Q_SHIFT = 19;
  localparam int unsigned X_SHIFT = 18;
  localparam int unsigned Y2_W = 34;
  localparam int unsigned CSI_EXP_W = 4;
  localparam int unsigned CSI_MANT_W = 12;
  localparam int unsigned CSI_BASE = 8;
  localparam int unsigned CSI_EXP_LZC = DEN_W - CSI_MANT_W - CSI_BASE;

  // Burst statistics
  localparam int unsigned ACC_P_W = 56;
  localparam int unsigned CNT_W = 17;
  localparam int unsigned NOISE_CNT_W = 11;
  localparam int unsigned NOISE_UNIT_OCTAVES = 8;
  localparam int unsigned LOG_FRAC = 10;
  localparam logic [15:0] DB_PER_OCTAVE = 16'd49321;

  // Pipeline depths
  localparam int unsigned RECIP_STAGES = 5;
  localparam int unsigned LANE_STAGES = 15;
  localparam int unsigned LANE_STAT_STAGE = 6;
  localparam int unsigned RING_STAGE = 3;
  localparam int unsigned STAGES = RING_STAGE + LANE_STAGES;
  localparam int unsigned STAT_STAGE = RING_STAGE + LANE_STAT_STAGE;
  localparam int unsigned SKID_DEPTH = 32;
  localparam int unsigned CREDIT_W = 6;
  localparam int unsigned CTX_DEPTH = 2;

  typedef struct packed {
    beat_e            kind;
    logic [SYM_W-1:0] sym;
    logic             last;
    logic [SEQ_W-1:0] seq;
    logic [1:0]       pilot;
  } eq_ctl_t;

  typedef struct packed {
    beat_e            kind;
    logic [SYM_W-1:0] sym;
    logic             last;
    logic [1:0]       count;
    ssn_eqsym_t [1:0] lane;
  } eq_entry_t;

  typedef struct packed {
    logic [NOISE_W-1:0]      noise;
    logic signed [SNR_W-1:0] snr_db;
  } eq_result_t;

endpackage
