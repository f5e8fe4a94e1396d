// FFT unit widths, pipeline layout and internal event format
package ssn_fft_pkg;

  import ssn_pkg::*;

  // Pipeline layout
  localparam int unsigned STAGES = LOG2_NFFT_MAX;
  localparam int unsigned POS_W = LOG2_NFFT_MAX + 1;
  localparam int unsigned OUT_POS_W = POS_W + 2;
  localparam int unsigned LANES = 2;
  localparam int unsigned CMUL_LAT = 5;
  localparam int unsigned TW_W = 18;
  localparam int unsigned RAM_MIN_DELAY = 16;
  localparam int unsigned FIRST_DELAY = NFFT_MAX / 2;

  // Data widths: one bit of growth per butterfly, one guard bit after the
  // first non-trivial twiddle, so that no schedule can overflow inside
  localparam int unsigned IN_W = IQ_W;
  localparam int unsigned OUT_W = IN_W + STAGES + 1;

  // The preamble borrows the last ring slot to put its bins in carrier order
  localparam int unsigned PRE_SLOT = RING_SLOTS - 1;

  // Queues
  localparam int unsigned EVT_DEPTH = 8;
  localparam int unsigned BURST_DEPTH = 2;

  function automatic int unsigned bf_in_w(int unsigned stage);
    return (stage == 0) ? IN_W : (stage == 1) ? IN_W + 1 : IN_W + 1 + stage;
  endfunction

  function automatic int unsigned bf_out_w(int unsigned stage);
    return bf_in_w(stage) + 1;
  endfunction

  function automatic int unsigned stage_delay(int unsigned stage);
    return FIRST_DELAY >> stage;
  endfunction

  // Sum of the per-lane delays ahead of a butterfly at 1024 points. At 512
  // points the first stage is bypassed, which removes FIRST_DELAY.
  function automatic int unsigned bf_delay_before(int unsigned stage);
    int unsigned sum;
    sum = 0;
    for (int unsigned j = 0; j < stage; j++) sum += stage_delay(j);
    return sum;
  endfunction

  // Position of a frame's first sample at a unit's input. A unit counts the
  // samples that reach it, and the frame's real data arrives there only after
  // the delays ahead of it have been filled.
  function automatic logic [OUT_POS_W-1:0] unit_init(int delay, logic n1024, logic l2);
    int lead;
    lead = n1024 ? delay : delay - int'(FIRST_DELAY);
    lead = l2 ? 2 * lead : lead;
    return OUT_POS_W'(-lead);
  endfunction

  localparam int unsigned OUT_DELAY = bf_delay_before(STAGES);

  // Tag that travels with every sample of the chain
  typedef struct packed {
    logic valid;
    logic first;
  } fft_tag_t;

  // Event queue entry between a pipeline and the pilot merge
  typedef struct packed {
    beat_e                  kind;
    logic [ANT_W-1:0]       ant;
    logic                   pre;
    logic [SYM_W-1:0]       sym;
    logic [CARRIER_W-1:0]   carrier;
    ssn_iq_t                iq;
    logic [SAT_W-1:0]       sat;
    logic [NOISE_SUM_W-1:0] noise;
  } fft_event_t;

endpackage
