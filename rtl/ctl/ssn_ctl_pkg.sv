// Control unit types: completion record, schedule entry, abort results
package ssn_ctl_pkg;
  import ssn_pkg::*;

  localparam int unsigned COUNT_W = $clog2(DESC_DEPTH_MAX + 1);
  localparam int unsigned COEF_WINDOW_END = 32'(REG_COEF_WINDOW) + 4 * COEF_WORDS;

  typedef struct packed {
    logic [SEQ_W-1:0]        seq;
    ssn_flags_t              flags;
    logic [SLOT_W-1:0]       slot;
    logic [ITER_W-1:0]       iters_max;
    logic [NCW_W-1:0]        crc_pass;
    logic [NCW_W-1:0]        cw_done;
    logic signed [SNR_W-1:0] snr_db;
    logic signed [CFO_W-1:0] cfo;
    logic [TIME_W-1:0]       t_done;
    logic [NOISE_W-1:0]      noise;
    logic [SAT_W-1:0]        sat_count;
  } ssn_cpl_t;

  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [TIME_W-1:0] last;
  } ssn_sched_t;

  typedef enum logic [1:0] {
    ABORT_UNKNOWN = 2'd0,
    ABORT_QUEUED  = 2'd1,
    ABORT_CHAIN   = 2'd2,
    ABORT_DONE    = 2'd3
  } abort_e;

  // Record status: first condition in priority order. The soft combining
  // flags never change the status.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic status_e cpl_status(ssn_flags_t flags);
    if (flags.missed) return ST_MISSED;
    if (flags.late) return ST_LATE;
    if (flags.coef_missing) return ST_COEF_MISSING;
    if (flags.aborted) return ST_ABORTED;
    if (flags.timeout) return ST_TIMEOUT;
    if (flags.drop) return ST_DROP;
    return ST_OK;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Descriptor staging words as read back
  function automatic logic [31:0] desc_word(ssn_desc_t desc, logic [1:0] index);
    case (index)
      2'd0: return {desc.win, desc.slot};
      2'd1:
      return {
        4'd0, desc.coef, desc.kb, desc.z, desc.qam, 1'b0, desc.cp, desc.nfft, desc.ant, desc.nsym
      };
      2'd2: return {11'd0, desc.iters, 1'b0, desc.e};
      default: return {12'd0, desc.sbuf, 2'd0, desc.soft_mode, desc.ncw};
    endcase
  endfunction

endpackage
