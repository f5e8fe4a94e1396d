// Widths and constants inside ssn_sync
package ssn_sync_pkg;
  import ssn_pkg::*;

  // Autocorrelation lag N/2 and its log
  localparam int unsigned LAG_MAX = NFFT_MAX / 2;
  localparam int unsigned LOG2_LAG_MAX = LOG2_NFFT_MAX - 1;

  // One product term: |re| of r1*conj(r2) is at most 2^31, so 33 bits signed
  localparam int unsigned PROD_W = 2 * IQ_W + 1;

  // Running sums: N terms at most (E over the whole window), 4 antennas
  localparam int unsigned SUM_W = PROD_W + LOG2_LAG_MAX + 1 + ANT_W;

  // Sample buffer, deep enough for fine timing about N + N/8 + 80 samples back
  localparam int unsigned BUF_DEPTH = 2048;
  localparam int unsigned BUF_ADDR_W = 11;

  // Distance of a candidate from the window start, up to win + CP + N + tracking
  localparam int unsigned REL_W = 20;

  // Metric operands after normalization
  localparam int unsigned NORM_W = 18;
  localparam int unsigned SQ_W = 2 * NORM_W;

  // Fine timing: blocks of 32 candidates, up to 4 blocks, 64-sample sign-quantized reference
  localparam int unsigned FINE_LANES = 32;
  localparam int unsigned FINE_LANE_W = 5;
  localparam int unsigned FINE_BLOCK_W = 2;
  localparam int unsigned FINE_REF_LEN = 64;
  localparam int unsigned FINE_ACC_W = IQ_W + 1 + 6;
  localparam int unsigned FINE_METRIC_W = SQ_W + ANT_W;

  // First path: the earliest peak at or above half the largest (3 dB). The
  // 64-sample sign reference has its own sidelobes up to 9 dB below the peak, so
  // a wider margin picks those.
  localparam int unsigned FINE_MARGIN_SHIFT = 1;

  // Angle in 2^-24 turns
  localparam int unsigned ANGLE_W = 24;

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } csum_t;

endpackage
