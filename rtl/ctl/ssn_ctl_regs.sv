// Register file: decodes each accepted AXI4-Lite request in its accepting
// cycle, holds the settings, the sticky errors, the interrupt state and the
// counters, and hands posts, pops, aborts and coefficient accesses to the
// units that own them. A post is answered when its check finishes; every
// other write is answered in the cycle after it is accepted.
module ssn_ctl_regs
  import ssn_pkg::*;
  import ssn_ctl_pkg::*;
#(
    parameter int unsigned NANT         = 2,
    parameter int unsigned LLR_W        = 6,
    parameter int unsigned LANES        = 384,
    parameter int unsigned DESC_DEPTH   = 16,
    parameter int unsigned SOFT_ENTRIES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests
    input  logic                   axil_regs_wr_valid_i,
    input  logic [AXIL_ADDR_W-1:0] axil_regs_wr_addr_i,
    input  logic [AXIL_DATA_W-1:0] axil_regs_wr_data_i,
    input  logic [            3:0] axil_regs_wr_strb_i,
    output logic                   regs_axil_wr_done_o,
    output logic                   regs_axil_wr_error_o,
    input  logic                   axil_regs_rd_valid_i,
    input  logic [AXIL_ADDR_W-1:0] axil_regs_rd_addr_i,
    output logic [AXIL_DATA_W-1:0] regs_axil_rd_data_o,
    output logic                   regs_axil_rd_error_o,

    // Queues
    output logic                     regs_burst_post_o,
    output ssn_desc_t                regs_burst_desc_o,
    input  logic                     burst_regs_post_done_i,
    input  logic                     burst_regs_post_field_i,
    input  logic                     burst_regs_post_full_i,
    input  logic                     burst_regs_post_credit_i,
    output logic                     regs_burst_pop_o,
    input  logic                     burst_regs_pop_empty_i,
    input  logic                     burst_regs_cpl_valid_i,
    input  ssn_cpl_t                 burst_regs_cpl_i,
    output logic                     regs_burst_abort_o,
    output logic       [  SEQ_W-1:0] regs_burst_abort_seq_o,
    input  abort_e                   burst_regs_abort_result_i,
    input  logic       [COUNT_W-1:0] burst_regs_queued_i,
    input  logic       [COUNT_W-1:0] burst_regs_outstanding_i,
    input  logic       [COUNT_W-1:0] burst_regs_waiting_i,
    input  logic       [  SEQ_W-1:0] burst_regs_last_seq_i,
    input  logic                     burst_regs_cpl_write_i,
    input  ssn_flags_t               burst_regs_cpl_flags_i,

    // Coefficients
    output logic                   regs_coef_bank_o,
    output logic                   regs_coef_write_o,
    output logic [COEF_ADDR_W-1:0] regs_coef_addr_o,
    output logic [           31:0] regs_coef_data_o,
    input  logic                   coef_regs_write_refused_i,
    output logic                   regs_coef_commit_o,
    output logic [      SET_W-1:0] regs_coef_commit_set_o,
    output logic [            1:0] regs_coef_commit_lookahead_o,
    input  logic                   coef_regs_commit_refused_i,
    input  logic [           15:0] coef_regs_status_i,

    // Ingress events
    input ssn_time_t ingress_ctl_time_i,
    input logic      ingress_ctl_overrun_i,
    input logic      ingress_ctl_skew_i,
    input logic      ingress_ctl_slot_fault_i,

    output ssn_cfg_t ctl_cfg_o,
    output logic     irq_o
);

  localparam int unsigned COUNTERS = 11;
  localparam int unsigned CNT_REFUSED = 0;
  localparam int unsigned CNT_MISSED = 1;
  localparam int unsigned CNT_LATE = 2;
  localparam int unsigned CNT_DROP = 3;
  localparam int unsigned CNT_TIMEOUT = 4;
  localparam int unsigned CNT_ABORTED = 5;
  localparam int unsigned CNT_OVERRUN = 6;
  localparam int unsigned CNT_SKEW = 7;
  localparam int unsigned CNT_SLOT = 8;
  localparam int unsigned CNT_COEF_MISSING = 9;
  localparam int unsigned CNT_COMPLETED = 10;

  localparam logic [31:0] BUILD_VALUE = {
    3'd0, 5'(SOFT_ENTRIES), 8'(DESC_DEPTH), 8'(LANES / Z_MIN), 4'(LLR_W), 1'b0, 3'(NANT)
  };
  localparam logic [15:0] SLOT_LEN_RESET = 16'd15360;
  localparam logic [SYM_LEN_W-1:0] BACKOFF_RESET = SYM_LEN_W'(8);
  localparam logic [31:0] DETECT_RESET = 32'h0010_8000;

  typedef enum logic [2:0] {
    ACC_NONE,
    ACC_RW,
    ACC_RO,
    ACC_WO,
    ACC_W1C
  } access_e;

  function automatic logic in_window(logic [AXIL_ADDR_W-1:0] addr);
    return (32'(addr) >= REG_COEF_WINDOW) && (32'(addr) < COEF_WINDOW_END);
  endfunction

  function automatic access_e access_of(logic [AXIL_ADDR_W-1:0] addr);
    if (addr[1:0] != 2'b00) return ACC_NONE;
    if (in_window(addr)) return ACC_WO;
    case (addr)
      REG_ID, REG_BUILD, REG_TIME, REG_SAMPLE_COUNT, REG_QUEUE, REG_CPL0, REG_CPL1, REG_CPL2,
      REG_CPL3, REG_CPL4, REG_CPL5, REG_ABORT_RESULT, REG_COEF_STATUS, REG_CNT_REFUSED,
      REG_CNT_MISSED, REG_CNT_LATE, REG_CNT_DROP, REG_CNT_TIMEOUT, REG_CNT_ABORTED,
      REG_CNT_OVERRUN, REG_CNT_SKEW, REG_CNT_SLOT, REG_CNT_COEF_MISSING, REG_CNT_COMPLETED:
      return ACC_RO;
      REG_SLOT_NEXT, REG_SLOT_LEN, REG_TIMEOUT, REG_BACKOFF, REG_DETECT, REG_DESC0, REG_DESC1,
      REG_DESC2, REG_DESC3, REG_COEF_BANK, REG_IRQ_ENABLE:
      return ACC_RW;
      REG_DESC_POST, REG_CPL_POP, REG_ABORT, REG_COEF_COMMIT: return ACC_WO;
      REG_IRQ_STATUS, REG_ERROR: return ACC_W1C;
      default: return ACC_NONE;
    endcase
  endfunction

  // Settings
  logic [SLOT_W-1:0] slot_next_q;
  logic slot_next_write_q;
  logic [SLOT_SAMPLE_W-1:0] slot_len_q;
  logic [TIME_W-1:0] timeout_q;
  logic [SYM_LEN_W-1:0] backoff_q;
  logic [31:0] detect_q;
  ssn_desc_t desc_q;
  logic coef_bank_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [ERR_W-1:0] error_q;
  logic [1:0] abort_result_q;
  logic [SEQ_W-1:0] abort_seq_q;
  logic [COUNTERS-1:0][31:0] counter_q;
  logic irq_q;

  // Write decode
  access_e wr_access;
  logic wr_strobe_ok;
  logic wr_ok;
  logic wr_bad;
  logic [AXIL_DATA_W-1:0] wr_data;

  assign wr_access = access_of(axil_regs_wr_addr_i);
  assign wr_strobe_ok = (axil_regs_wr_strb_i == 4'hF);
  assign wr_data = axil_regs_wr_data_i;
  assign wr_ok = axil_regs_wr_valid_i && wr_strobe_ok && (wr_access != ACC_NONE) &&
      (wr_access != ACC_RO);
  assign wr_bad = axil_regs_wr_valid_i && !(wr_strobe_ok && (wr_access != ACC_NONE) &&
      (wr_access != ACC_RO));

  function automatic logic wr_hit(logic ok, logic [AXIL_ADDR_W-1:0] addr,
                                  logic [AXIL_ADDR_W-1:0] reg_addr);
    return ok && (addr == reg_addr);
  endfunction

  logic wr_window;
  assign wr_window = wr_ok && in_window(axil_regs_wr_addr_i);

  assign regs_burst_post_o = wr_hit(wr_ok, axil_regs_wr_addr_i, REG_DESC_POST);
  assign regs_burst_desc_o = desc_q;
  assign regs_burst_pop_o = wr_hit(wr_ok, axil_regs_wr_addr_i, REG_CPL_POP);
  assign regs_burst_abort_o = wr_hit(wr_ok, axil_regs_wr_addr_i, REG_ABORT);
  assign regs_burst_abort_seq_o = wr_data[SEQ_W-1:0];

  assign regs_coef_bank_o = coef_bank_q;
  assign regs_coef_write_o = wr_window;
  assign regs_coef_addr_o = COEF_ADDR_W'((axil_regs_wr_addr_i - REG_COEF_WINDOW) >> 2);
  assign regs_coef_data_o = wr_data;
  assign regs_coef_commit_o = wr_hit(wr_ok, axil_regs_wr_addr_i, REG_COEF_COMMIT);
  assign regs_coef_commit_set_o = wr_data[SET_W-1:0];
  assign regs_coef_commit_lookahead_o = wr_data[9:8];

  // Responses
  logic wr_refused;
  assign wr_refused = wr_bad || (regs_burst_pop_o && burst_regs_pop_empty_i) ||
      coef_regs_write_refused_i || coef_regs_commit_refused_i;
  assign regs_axil_wr_done_o = (axil_regs_wr_valid_i && !regs_burst_post_o) ||
      burst_regs_post_done_i;
  assign regs_axil_wr_error_o = burst_regs_post_done_i ?
      (burst_regs_post_field_i || burst_regs_post_full_i || burst_regs_post_credit_i) :
      wr_refused;

  // Errors
  logic post_refused;
  logic rd_bad;
  logic [ERR_W-1:0] error_set;
  logic [ERR_W-1:0] error_clear;
  logic [ERR_W-1:0] error_d;

  assign post_refused = burst_regs_post_done_i &&
      (burst_regs_post_field_i || burst_regs_post_full_i || burst_regs_post_credit_i);
  assign rd_bad = axil_regs_rd_valid_i && (access_of(axil_regs_rd_addr_i) == ACC_NONE);

  always_comb begin
    error_set = '0;
    error_set[ERR_FIELD] = post_refused && burst_regs_post_field_i;
    error_set[ERR_FULL] = post_refused && burst_regs_post_full_i;
    error_set[ERR_CREDIT] = post_refused && burst_regs_post_credit_i;
    error_set[ERR_COEF_BOUND] = coef_regs_write_refused_i;
    error_set[ERR_COEF_COMMIT] = coef_regs_commit_refused_i;
    error_set[ERR_POP_EMPTY] = regs_burst_pop_o && burst_regs_pop_empty_i;
    error_set[ERR_ACCESS] = wr_bad || rd_bad;
    error_set[ERR_SKEW] = ingress_ctl_skew_i;
    error_set[ERR_SLOT] = ingress_ctl_slot_fault_i;
  end

  assign error_clear = wr_hit(wr_ok, axil_regs_wr_addr_i, REG_ERROR) ? wr_data[ERR_W-1:0] : '0;
  assign error_d = (error_q & ~error_clear) | error_set;

  // Interrupts
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_enable_d;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CPL] = burst_regs_cpl_write_i;
    irq_set[IRQ_ERROR] = (error_set != '0);
    irq_set[IRQ_DROP] = burst_regs_cpl_write_i && burst_regs_cpl_flags_i.drop;
    irq_set[IRQ_TIMEOUT] = burst_regs_cpl_write_i && burst_regs_cpl_flags_i.timeout;
    irq_set[IRQ_MISSED] = burst_regs_cpl_write_i && burst_regs_cpl_flags_i.missed;
    irq_set[IRQ_INPUT] = ingress_ctl_skew_i || ingress_ctl_slot_fault_i;
  end

  assign irq_clear = wr_hit(wr_ok, axil_regs_wr_addr_i, REG_IRQ_STATUS) ? wr_data[IRQ_W-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_d = wr_hit(
      wr_ok, axil_regs_wr_addr_i, REG_IRQ_ENABLE
  ) ? wr_data[IRQ_W-1:0] : irq_enable_q;

  // Counter events
  logic [COUNTERS-1:0] count_event;
  status_e cpl_write_status;

  assign cpl_write_status = cpl_status(burst_regs_cpl_flags_i);

  always_comb begin
    count_event = '0;
    count_event[CNT_REFUSED] = post_refused;
    count_event[CNT_MISSED] = burst_regs_cpl_write_i && cpl_write_status == ST_MISSED;
    count_event[CNT_LATE] = burst_regs_cpl_write_i && cpl_write_status == ST_LATE;
    count_event[CNT_DROP] = burst_regs_cpl_write_i && burst_regs_cpl_flags_i.drop;
    count_event[CNT_TIMEOUT] = burst_regs_cpl_write_i && cpl_write_status == ST_TIMEOUT;
    count_event[CNT_ABORTED] = burst_regs_cpl_write_i && cpl_write_status == ST_ABORTED;
    count_event[CNT_OVERRUN] = ingress_ctl_overrun_i;
    count_event[CNT_SKEW] = ingress_ctl_skew_i;
    count_event[CNT_SLOT] = ingress_ctl_slot_fault_i;
    count_event[CNT_COEF_MISSING] = burst_regs_cpl_write_i && cpl_write_status == ST_COEF_MISSING;
    count_event[CNT_COMPLETED] = burst_regs_cpl_write_i;
  end

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_next_q       <= '0;
      slot_next_write_q <= 1'b0;
      slot_len_q        <= SLOT_LEN_RESET;
      timeout_q         <= '0;
      backoff_q         <= BACKOFF_RESET;
      detect_q          <= DETECT_RESET;
      desc_q            <= '0;
      coef_bank_q       <= 1'b0;
      irq_enable_q      <= '0;
      irq_status_q      <= '0;
      error_q           <= '0;
      abort_result_q    <= '0;
      abort_seq_q       <= '0;
      counter_q         <= '0;
      irq_q             <= 1'b0;
    end else begin
      slot_next_write_q <= wr_hit(wr_ok, axil_regs_wr_addr_i, REG_SLOT_NEXT);
      if (wr_hit(wr_ok, axil_regs_wr_addr_i, REG_SLOT_NEXT)) begin
        slot_next_q <= wr_data[SLOT_W-1:0];
      end
      if (wr_hit(wr_ok, axil_regs_wr_addr_i, REG_SLOT_LEN)) begin
        slot_len_q <= wr_data[SLOT_SAMPLE_W-1:0];
      end
      if (wr_hit(wr_ok, axil_regs_wr_addr_i, REG_TIMEOUT)) begin
        timeout_q <= wr_data;
      end
      if (wr_hit(wr_ok, axil_regs_wr_addr_i, REG_BACKOFF)) begin
        backoff_q <= wr_data[SYM_LEN_W-1:0];
      end
      if (wr_hit(wr_ok, axil_regs_wr_addr_i, REG_DETECT)) begin
        detect_q <= wr_data;
      end
      if (wr_hit(wr_ok, axil_regs_wr_addr_i, REG_DESC0)) begin
        desc_q.slot <= wr_data[15:0];
        desc_q.win  <= wr_data[31:16];
      end
      if (wr_hit(wr_ok, axil_regs_wr_addr_i, REG_DESC1)) begin
        desc_q.nsym <= wr_data[7:0];
        desc_q.ant  <= wr_data[11:8];
        desc_q.nfft <= nfft_e'(wr_data[12]);
        desc_q.cp   <= cp_e'(wr_data[14:13]);
        desc_q.qam  <= qam_e'(wr_data[17:16]);
        desc_q.z    <= lift_e'(wr_data[19:18]);
        desc_q.kb   <= wr_data[23:20];
        desc_q.coef <= wr_data[27:24];
      end
      if (wr_hit(wr_ok, axil_regs_wr_addr_i, REG_DESC2)) begin
        desc_q.e     <= wr_data[14:0];
        desc_q.iters <= wr_data[20:16];
      end
      if (wr_hit(wr_ok, axil_regs_wr_addr_i, REG_DESC3)) begin
        desc_q.ncw       <= wr_data[11:0];
        desc_q.soft_mode <= soft_e'(wr_data[13:12]);
        desc_q.sbuf      <= wr_data[19:16];
      end
      if (wr_hit(wr_ok, axil_regs_wr_addr_i, REG_COEF_BANK)) begin
        coef_bank_q <= wr_data[0];
      end
      if (regs_burst_abort_o) begin
        abort_result_q <= burst_regs_abort_result_i;
        abort_seq_q    <= regs_burst_abort_seq_o;
      end
      irq_enable_q <= irq_enable_d;
      irq_status_q <= irq_status_d;
      error_q      <= error_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
      for (int unsigned i = 0; i < COUNTERS; i++) begin
        if (count_event[i] && counter_q[i] != '1) begin
          counter_q[i] <= counter_q[i] + 1'b1;
        end
      end
    end
  end

  // Read mux
  logic [31:0] cpl_word[6];
  logic [31:0] queue_word;
  status_e head_status;

  assign head_status = cpl_status(burst_regs_cpl_i.flags);

  always_comb begin
    for (int i = 0; i < 6; i++) begin
      cpl_word[i] = '0;
    end
    if (burst_regs_cpl_valid_i) begin
      cpl_word[0] = {1'b1, 11'd0, burst_regs_cpl_i.flags, head_status, burst_regs_cpl_i.seq};
      cpl_word[1] = {11'd0, burst_regs_cpl_i.iters_max, burst_regs_cpl_i.slot};
      cpl_word[2] = {8'd0, burst_regs_cpl_i.cw_done, burst_regs_cpl_i.crc_pass};
      cpl_word[3] = {burst_regs_cpl_i.cfo, burst_regs_cpl_i.snr_db};
      cpl_word[4] = burst_regs_cpl_i.t_done;
      cpl_word[5] = {burst_regs_cpl_i.sat_count, burst_regs_cpl_i.noise};
    end
  end

  assign queue_word = {
    burst_regs_last_seq_i,
    2'd0,
    burst_regs_waiting_i,
    2'd0,
    burst_regs_outstanding_i,
    2'd0,
    burst_regs_queued_i
  };

  always_comb begin
    regs_axil_rd_data_o = '0;
    case (axil_regs_rd_addr_i)
      REG_ID: regs_axil_rd_data_o = SSN_ID;
      REG_BUILD: regs_axil_rd_data_o = BUILD_VALUE;
      REG_SLOT_NEXT: regs_axil_rd_data_o = 32'(slot_next_q);
      REG_SLOT_LEN: regs_axil_rd_data_o = 32'(slot_len_q);
      REG_TIME: regs_axil_rd_data_o = {ingress_ctl_time_i.slot, ingress_ctl_time_i.sample};
      REG_SAMPLE_COUNT: regs_axil_rd_data_o = ingress_ctl_time_i.count;
      REG_TIMEOUT: regs_axil_rd_data_o = timeout_q;
      REG_BACKOFF: regs_axil_rd_data_o = 32'(backoff_q);
      REG_DETECT: regs_axil_rd_data_o = detect_q;
      REG_DESC0: regs_axil_rd_data_o = desc_word(desc_q, 2'd0);
      REG_DESC1: regs_axil_rd_data_o = desc_word(desc_q, 2'd1);
      REG_DESC2: regs_axil_rd_data_o = desc_word(desc_q, 2'd2);
      REG_DESC3: regs_axil_rd_data_o = desc_word(desc_q, 2'd3);
      REG_QUEUE: regs_axil_rd_data_o = queue_word;
      REG_CPL0: regs_axil_rd_data_o = cpl_word[0];
      REG_CPL1: regs_axil_rd_data_o = cpl_word[1];
      REG_CPL2: regs_axil_rd_data_o = cpl_word[2];
      REG_CPL3: regs_axil_rd_data_o = cpl_word[3];
      REG_CPL4: regs_axil_rd_data_o = cpl_word[4];
      REG_CPL5: regs_axil_rd_data_o = cpl_word[5];
      REG_ABORT_RESULT: regs_axil_rd_data_o = {16'd0, abort_seq_q, 6'd0, abort_result_q};
      REG_COEF_BANK: regs_axil_rd_data_o = {31'd0, coef_bank_q};
      REG_COEF_STATUS: regs_axil_rd_data_o = {16'd0, coef_regs_status_i};
      REG_IRQ_STATUS: regs_axil_rd_data_o = 32'(irq_status_q);
      REG_IRQ_ENABLE: regs_axil_rd_data_o = 32'(irq_enable_q);
      REG_ERROR: regs_axil_rd_data_o = 32'(error_q);
      REG_CNT_REFUSED: regs_axil_rd_data_o = counter_q[CNT_REFUSED];
      REG_CNT_MISSED: regs_axil_rd_data_o = counter_q[CNT_MISSED];
      REG_CNT_LATE: regs_axil_rd_data_o = counter_q[CNT_LATE];
      REG_CNT_DROP: regs_axil_rd_data_o = counter_q[CNT_DROP];
      REG_CNT_TIMEOUT: regs_axil_rd_data_o = counter_q[CNT_TIMEOUT];
      REG_CNT_ABORTED: regs_axil_rd_data_o = counter_q[CNT_ABORTED];
      REG_CNT_OVERRUN: regs_axil_rd_data_o = counter_q[CNT_OVERRUN];
      REG_CNT_SKEW: regs_axil_rd_data_o = counter_q[CNT_SKEW];
      REG_CNT_SLOT: regs_axil_rd_data_o = counter_q[CNT_SLOT];
      REG_CNT_COEF_MISSING: regs_axil_rd_data_o = counter_q[CNT_COEF_MISSING];
      REG_CNT_COMPLETED: regs_axil_rd_data_o = counter_q[CNT_COMPLETED];
      default: regs_axil_rd_data_o = '0;
    endcase
  end

  assign regs_axil_rd_error_o = (access_of(axil_regs_rd_addr_i) == ACC_NONE);

  // Settings out
  always_comb begin
    ctl_cfg_o                  = '0;
    ctl_cfg_o.backoff          = backoff_q;
    ctl_cfg_o.detect_threshold = detect_q[15:0];
    ctl_cfg_o.detect_min_power = detect_q[31:16];
    ctl_cfg_o.timeout          = timeout_q;
    ctl_cfg_o.slot_len         = slot_len_q;
    ctl_cfg_o.slot_next        = slot_next_q;
    ctl_cfg_o.slot_next_write  = slot_next_write_q;
  end

  assign irq_o = irq_q;

endmodule
