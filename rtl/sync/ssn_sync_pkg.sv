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

  // Fine timing: 96 candidates, a lane per candidate and antenna, and a
  // five-level reference of one preamble half (N/2 entries of two 3-bit levels)
  localparam int unsigned FINE_LANES = 96;
  localparam int unsigned FINE_LANE_W = 7;
  localparam int unsigned FINE_LEVEL_W = 3;
  localparam int unsigned FINE_REF_W = 2 * FINE_LEVEL_W;

  // Samples scaled to a complex RMS of about 16 and saturated to 7 bits. A
  // lane adds two level-times-sample terms of at most 2 * 63 each per sample,
  // so N/2 = 512 samples stay within 18 bits.
  localparam int unsigned FINE_SAMPLE_W = 7;
  localparam int unsigned FINE_TERM_W = FINE_SAMPLE_W + 2;
  localparam int unsigned FINE_ACC_W = 18;
  localparam int unsigned FINE_SQ_IN_W = 16;
  localparam int unsigned FINE_POWER_W = 2 * FINE_SQ_IN_W + 1;
  localparam int unsigned FINE_METRIC_W = FINE_POWER_W + ANT_W;
  localparam int unsigned FINE_SCALE_LOG = 4;

  // Noise per scaled sample summed over the antennas, for the metric's floor.
  // It is about 128 per antenna at 0 dB.
  localparam int unsigned FINE_FLOOR_W = 18;

  // Candidates start this far before the coarse start. A later strong path
  // pulls the coarse start of a strong plateau late, and a weak plateau's end
  // moves either way.
  localparam int unsigned FINE_STRONG_LEAD = 64;
  localparam int unsigned FINE_WEAK_LEAD = 48;

  // Angle in 2^-24 turns
  localparam int unsigned ANGLE_W = 24;

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } csum_t;

endpackage
