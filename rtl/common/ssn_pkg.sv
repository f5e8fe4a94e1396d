// Shared widths, codes, stream beats and register map
package ssn_pkg;

  // Build limits
  localparam int unsigned NANT_MAX = 4;
  localparam int unsigned ANT_W = 2;
  localparam int unsigned LLR_W_MAX = 7;
  localparam int unsigned LANES_MAX = 384;
  localparam int unsigned DESC_DEPTH_MAX = 32;
  localparam int unsigned SOFT_ENTRIES_MAX = 16;

  // Sample and bin formats
  localparam int unsigned IQ_W = 16;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned SLOT_W = 16;
  localparam int unsigned SLOT_SAMPLE_W = 16;
  localparam int unsigned HIST_DEPTH = 2048;
  localparam int unsigned HIST_ADDR_W = 11;

  // Air interface
  localparam int unsigned NFFT_MAX = 1024;
  localparam int unsigned LOG2_NFFT_MAX = 10;
  localparam int unsigned CP_MAX = 256;
  localparam int unsigned SYM_LEN_W = 11;
  localparam int unsigned NUSED_MAX = 840;
  localparam int unsigned CARRIER_W = 10;
  localparam int unsigned PAIR_W = 9;
  localparam int unsigned NGRID_MAX = 280;
  localparam int unsigned GRID_W = 9;
  localparam int unsigned NPILOT_MAX = 70;
  localparam int unsigned NDATA_MAX = 770;
  localparam int unsigned PILOT_SPACING = 12;
  localparam int unsigned GRID_SPACING = 3;
  localparam int unsigned SYM_W = 8;
  localparam int unsigned NSYM_MIN = 4;
  localparam int unsigned RING_SLOTS = 4;
  localparam int unsigned RING_SLOT_W = 2;

  // Phase, CFO and channel-state formats
  localparam int unsigned PHASE_W = 16;
  localparam int unsigned SLOPE_W = 16;
  localparam int unsigned CFO_W = 16;
  localparam int unsigned SCALE_W = LOG2_NFFT_MAX;
  localparam int unsigned POWER_W = 16;
  localparam int unsigned NOISE_W = 16;
  localparam int unsigned SNR_W = 16;
  localparam int unsigned CSI_W = 16;
  localparam int unsigned SAT_W = 16;

  // Code and rate matching
  localparam int unsigned Z_MIN = 48;
  localparam int unsigned Z_MAX = 384;
  localparam int unsigned CHUNK_LANES = 48;
  localparam int unsigned BG_COLS = 52;
  localparam int unsigned BG_LAYERS = 42;
  localparam int unsigned BG_CORE_LAYERS = 4;
  localparam int unsigned BG_SYS_COLS = 10;
  localparam int unsigned BG_PUNCT_COLS = 2;
  localparam int unsigned COL_W = 6;
  localparam int unsigned LAYER_W = 6;
  localparam int unsigned KB_W = 4;
  localparam int unsigned E_W = 15;
  localparam int unsigned E_MAX = 18432;
  localparam int unsigned NCW_W = 12;
  localparam int unsigned ITER_W = 5;
  localparam int unsigned ITER_MAX = 16;
  localparam int unsigned QM_MAX = 8;
  localparam int unsigned POOL_COLS = 104;
  localparam int unsigned POOL_COL_W = 7;
  localparam int unsigned CRC_W = 16;

  // Soft buffer: an entry holds every stored column of one codeword group
  localparam int unsigned SBUF_W = 4;
  localparam int unsigned SOFT_COLS = BG_COLS - BG_PUNCT_COLS;
  localparam int unsigned SOFT_COL_W = 6;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hFFFF;

  // Control
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned SEQ_N = 256;
  localparam int unsigned SET_W = 4;
  localparam int unsigned BANKS = 2;
  // Cycles from a bind request to the controller's registered answer
  localparam int unsigned BIND_LAT = 2;
  // Port cycle to the controller's sample count
  localparam int unsigned PORT_CTL_LAG = 3;
  localparam int unsigned AXIL_ADDR_W = 13;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIS_DATA_W = 128;
  localparam int unsigned AXIS_KEEP_W = 16;

  // Coefficient bank map, one complex tap per word
  localparam int unsigned COEF_TIME_TAPS = 4;
  localparam int unsigned COEF_TIME_OFFSETS = 7;
  localparam int unsigned COEF_TIME_COUNTS = 4;
  localparam int unsigned COEF_TIME_VECTORS = COEF_TIME_OFFSETS * COEF_TIME_COUNTS;
  localparam int unsigned COEF_FREQ_TAPS = 12;
  localparam int unsigned COEF_FREQ_INTERIOR = 3;
  localparam int unsigned COEF_FREQ_EDGE = 36;
  localparam int unsigned COEF_FREQ_DC = 33;
  localparam int unsigned COEF_FREQ_VECTORS = COEF_FREQ_INTERIOR + COEF_FREQ_EDGE + COEF_FREQ_DC;
  localparam int unsigned COEF_TIME_BASE = 0;
  localparam int unsigned COEF_FREQ_BASE = COEF_TIME_VECTORS * COEF_TIME_TAPS;
  localparam int unsigned COEF_WORDS = COEF_FREQ_BASE + COEF_FREQ_VECTORS * COEF_FREQ_TAPS;
  localparam int unsigned COEF_ADDR_W = 10;
  localparam int unsigned COEF_FRAC = 14;

  // Preamble empty-bin power, in units of 256, summed over a burst's antennas
  localparam int unsigned NOISE_SUM_W = 34;
  // Odd bins next to DC (-3, -1, 1, 3) that stay out of that sum
  localparam int unsigned NOISE_DC_BINS = 4;

  // Descriptor fields
  typedef enum logic [0:0] {
    NFFT_512  = 1'b0,
    NFFT_1024 = 1'b1
  } nfft_e;

  typedef enum logic [1:0] {
    CP_1_16 = 2'd0,
    CP_1_8  = 2'd1,
    CP_1_4  = 2'd2,
    CP_RSVD = 2'd3
  } cp_e;

  typedef enum logic [1:0] {
    QAM_4   = 2'd0,
    QAM_16  = 2'd1,
    QAM_64  = 2'd2,
    QAM_256 = 2'd3
  } qam_e;

  typedef enum logic [1:0] {
    LIFT_48  = 2'd0,
    LIFT_96  = 2'd1,
    LIFT_192 = 2'd2,
    LIFT_384 = 2'd3
  } lift_e;

  typedef enum logic [1:0] {
    SOFT_OFF     = 2'd0,
    SOFT_STORE   = 2'd1,
    SOFT_COMBINE = 2'd2,
    SOFT_RSVD    = 2'd3
  } soft_e;

  typedef struct packed {
    logic [SBUF_W-1:0] sbuf;
    soft_e             soft_mode;
    logic [SET_W-1:0]  coef;
    logic [ITER_W-1:0] iters;
    logic [NCW_W-1:0]  ncw;
    logic [E_W-1:0]    e;
    logic [KB_W-1:0]   kb;
    lift_e             z;
    qam_e              qam;
    logic [SYM_W-1:0]  nsym;
    cp_e               cp;
    nfft_e             nfft;
    logic [NANT_MAX-1:0] ant;
    logic [15:0]       win;
    logic [SLOT_W-1:0] slot;
  } ssn_desc_t;

  // Completion status, in priority order for the record's code
  typedef enum logic [3:0] {
    ST_OK           = 4'd0,
    ST_MISSED       = 4'd1,
    ST_LATE         = 4'd2,
    ST_COEF_MISSING = 4'd3,
    ST_ABORTED      = 4'd4,
    ST_TIMEOUT      = 4'd5,
    ST_DROP         = 4'd6
  } status_e;

  typedef struct packed {
    logic soft_mismatch;
    logic combined;
    logic drop;
    logic timeout;
    logic aborted;
    logic coef_missing;
    logic late;
    logic missed;
  } ssn_flags_t;

  // Burst context: the header beat carries it with zero results, the
  // trailer beat with the results gathered along the chain
  typedef struct packed {
    logic [SEQ_W-1:0]        seq;
    ssn_desc_t               desc;
    logic                    bound;
    logic                    bank;
    logic [TIME_W-1:0]       start;
    logic signed [CFO_W-1:0] cfo;
    logic [SCALE_W-1:0]      scale;
    logic [POWER_W-1:0]      power;
    logic [NOISE_W-1:0]      sync_noise;
    ssn_flags_t              flags;
    logic [SAT_W-1:0]        sat_count;
    logic [NOISE_SUM_W-1:0]  pre_noise;
    logic [NOISE_W-1:0]      noise;
    logic signed [SNR_W-1:0] snr_db;
    logic [ITER_W-1:0]       iters_max;
    logic [NCW_W-1:0]        crc_pass;
    logic [NCW_W-1:0]        cw_done;
  } ssn_burst_t;

  typedef enum logic [1:0] {
    BEAT_HDR  = 2'd0,
    BEAT_DATA = 2'd1,
    BEAT_SYM  = 2'd2,
    BEAT_TRL  = 2'd3
  } beat_e;

  typedef struct packed {
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } ssn_iq_t;

  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic [SLOT_SAMPLE_W-1:0] sample;
    logic [TIME_W-1:0]        count;
  } ssn_time_t;

  // Run-time settings from the register file
  typedef struct packed {
    logic [SYM_LEN_W-1:0] backoff;
    logic [15:0]          detect_threshold;
    logic [15:0]          detect_min_power;
    logic [TIME_W-1:0]    timeout;
    logic [SLOT_SAMPLE_W-1:0] slot_len;
    logic [SLOT_W-1:0]    slot_next;
    logic                 slot_next_write;
  } ssn_cfg_t;

  // Feeder to FFT pipeline: every sample of a symbol, cyclic prefix included
  typedef struct packed {
    beat_e               kind;
    ssn_burst_t          burst;
    logic                ant_odd;
    logic                pre;
    logic [SYM_W-1:0]    sym;
    logic [SYM_LEN_W-1:0] idx;
    ssn_iq_t             iq;
  } ssn_feed_t;

  // FFT to pilot: preamble bins on even bins, pilot bins of data symbols;
  // a SYM beat follows once every antenna of the symbol is in the ring
  typedef struct packed {
    beat_e               kind;
    ssn_burst_t          burst;
    logic [ANT_W-1:0]    ant;
    logic                pre;
    logic [SYM_W-1:0]    sym;
    logic [CARRIER_W-1:0] carrier;
    ssn_iq_t             iq;
  } ssn_bin_t;

  // Pilot to chest: corrected estimates of every antenna per grid point,
  // then a SYM beat with the symbol's phase terms
  typedef struct packed {
    beat_e                     kind;
    ssn_burst_t                burst;
    logic [SYM_W-1:0]          sym;
    logic [GRID_W-1:0]         grid;
    ssn_iq_t [NANT_MAX-1:0]    iq;
    logic signed [PHASE_W-1:0] cpe;
    logic signed [SLOPE_W-1:0] slope;
  } ssn_pilot_t;

  // Chest to equalizer: one beat per carrier pair; the estimates ride
  // beside it on a per-antenna array
  typedef struct packed {
    beat_e                     kind;
    ssn_burst_t                burst;
    logic [SYM_W-1:0]          sym;
    logic [PAIR_W-1:0]         pair;
    logic                      last;
    logic signed [PHASE_W-1:0] cpe;
    logic signed [SLOPE_W-1:0] slope;
  } ssn_chest_t;

  typedef struct packed {
    ssn_iq_t          x;
    logic [CSI_W-1:0] csi;
  } ssn_eqsym_t;

  // Equalizer to demapper: up to two data carriers, packed from lane 0
  typedef struct packed {
    beat_e            kind;
    ssn_burst_t       burst;
    logic [SYM_W-1:0] sym;
    logic             last;
    logic [1:0]       count;
    ssn_eqsym_t [1:0] lane;
  } ssn_eqout_t;

  // Demapper to deinterleaver: the LLRs ride beside it
  typedef struct packed {
    beat_e            kind;
    ssn_burst_t       burst;
    logic [SYM_W-1:0] sym;
    logic             last;
    logic [1:0]       count;
  } ssn_llr_t;

  // Deinterleaver to decoder: one DATA beat per codeword group in the pool
  typedef struct packed {
    beat_e                kind;
    ssn_burst_t           burst;
    logic [POOL_COL_W-1:0] first_col;
    logic [COL_W-1:0]     stored_cols;
    logic [3:0]           group_cw;
    logic [NCW_W-1:0]     cw_base;
    logic                 wrapped;
    logic [LAYER_W-1:0]   layers;
    logic                 last_group;
  } ssn_group_t;

  // Decoder to output: one information column of one codeword per beat;
  // the hard decisions ride beside it
  typedef struct packed {
    beat_e             kind;
    ssn_burst_t        burst;
    logic [NCW_W-1:0]  cw;
    logic [KB_W-1:0]   col;
    logic              last_col;
    logic              last_cw;
    logic              converged;
    logic [ITER_W-1:0] iters;
  } ssn_hard_t;

  // Payload tuser
  typedef struct packed {
    logic             aborted;
    logic             converged;
    logic             crc_ok;
    logic             last_cw;
    logic [NCW_W-1:0] cw;
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0] seq;
  } ssn_axis_user_t;

  localparam int unsigned AXIS_USER_W = $bits(ssn_axis_user_t);

  // Register map, byte offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID               = 13'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD            = 13'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_SLOT_NEXT        = 13'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_SLOT_LEN         = 13'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIME             = 13'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_SAMPLE_COUNT     = 13'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIMEOUT          = 13'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_BACKOFF          = 13'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DETECT           = 13'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC0            = 13'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC1            = 13'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC2            = 13'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC3            = 13'h03C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_POST        = 13'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_QUEUE            = 13'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL0             = 13'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL1             = 13'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL2             = 13'h058;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL3             = 13'h05C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL4             = 13'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL5             = 13'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_POP          = 13'h068;
  localparam logic [AXIL_ADDR_W-1:0] REG_ABORT            = 13'h070;
  localparam logic [AXIL_ADDR_W-1:0] REG_ABORT_RESULT     = 13'h074;
  localparam logic [AXIL_ADDR_W-1:0] REG_COEF_BANK        = 13'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_COEF_COMMIT      = 13'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_COEF_STATUS      = 13'h088;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS       = 13'h090;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE       = 13'h094;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERROR            = 13'h098;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_REFUSED      = 13'h0A0;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_MISSED       = 13'h0A4;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_LATE         = 13'h0A8;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_DROP         = 13'h0AC;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_TIMEOUT      = 13'h0B0;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_ABORTED      = 13'h0B4;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_OVERRUN      = 13'h0B8;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_SKEW         = 13'h0BC;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_SLOT         = 13'h0C0;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_COEF_MISSING = 13'h0C4;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_COMPLETED    = 13'h0C8;
  localparam logic [AXIL_ADDR_W-1:0] REG_COEF_WINDOW      = 13'h1000;

  localparam logic [31:0] SSN_ID = 32'h5353_4E01;

  // Interrupt and sticky error bits
  localparam int unsigned IRQ_CPL = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_DROP = 2;
  localparam int unsigned IRQ_TIMEOUT = 3;
  localparam int unsigned IRQ_MISSED = 4;
  localparam int unsigned IRQ_INPUT = 5;
  localparam int unsigned IRQ_W = 6;

  localparam int unsigned ERR_FIELD = 0;
  localparam int unsigned ERR_FULL = 1;
  localparam int unsigned ERR_CREDIT = 2;
  localparam int unsigned ERR_COEF_BOUND = 3;
  localparam int unsigned ERR_COEF_COMMIT = 4;
  localparam int unsigned ERR_POP_EMPTY = 5;
  localparam int unsigned ERR_ACCESS = 6;
  localparam int unsigned ERR_SKEW = 7;
  localparam int unsigned ERR_SLOT = 8;
  localparam int unsigned ERR_W = 9;

  // Helpers on descriptor codes
  function automatic int unsigned nfft_points(nfft_e nfft);
    return (nfft == NFFT_1024) ? 1024 : 512;
  endfunction

  function automatic int unsigned used_carriers(nfft_e nfft);
    return (nfft == NFFT_1024) ? 840 : 420;
  endfunction

  function automatic int unsigned cp_samples(nfft_e nfft, cp_e cp);
    int unsigned n;
    n = nfft_points(nfft);
    case (cp)
      CP_1_16: return n >> 4;
      CP_1_8:  return n >> 3;
      default: return n >> 2;
    endcase
  endfunction

  function automatic int unsigned qam_bits(qam_e qam);
    return 2 * (int'(qam) + 1);
  endfunction

  function automatic int unsigned lift_size(lift_e z);
    return Z_MIN << int'(z);
  endfunction

endpackage
