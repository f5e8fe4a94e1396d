// Control unit: AXI4-Lite registers, descriptor and completion queues,
// coefficient bank state, burst timing with timeouts, aborts, kill and drop
// bits.
module ssn_ctl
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

    // Control port
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [            2:0] s_axil_awprot_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [            3:0] s_axil_wstrb_i,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    output logic [            1:0] s_axil_bresp_o,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [            2:0] s_axil_arprot_i,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,
    output logic                   irq_o,

    // Ingress
    input ssn_time_t             ingress_ctl_time_i,
    input logic                  ingress_ctl_sample_i,
    input logic                  ingress_ctl_overrun_i,
    input logic      [SEQ_W-1:0] ingress_ctl_overrun_seq_i,
    input logic                  ingress_ctl_skew_i,
    input logic                  ingress_ctl_slot_fault_i,

    // Sync
    output logic                    ctl_sync_valid_o,
    input  logic                    ctl_sync_ready_i,
    output ssn_burst_t              ctl_sync_burst_o,
    input  logic                    sync_ctl_bind_valid_i,
    input  logic       [ SET_W-1:0] sync_ctl_bind_set_i,
    output logic                    ctl_sync_bind_ok_o,
    output logic                    ctl_sync_bind_bank_o,
    input  logic                    sync_ctl_sched_valid_i,
    input  logic       [ SEQ_W-1:0] sync_ctl_sched_seq_i,
    input  logic       [TIME_W-1:0] sync_ctl_sched_last_i,

    // Chest
    input  logic                        chest_ctl_release_valid_i,
    input  logic                        chest_ctl_release_bank_i,
    output logic                        ctl_chest_coef_we_o,
    output logic                        ctl_chest_coef_bank_o,
    output logic [COEF_ADDR_W-1:0]      ctl_chest_coef_addr_o,
    output logic [           31:0]      ctl_chest_coef_data_o,
    output logic [      BANKS-1:0][1:0] ctl_chest_lookahead_o,

    // Out
    input logic       out_ctl_valid_i,
    input ssn_burst_t out_ctl_burst_i,

    output logic     [SEQ_N-1:0] ctl_kill_o,
    output logic     [SEQ_N-1:0] ctl_drop_o,
    output ssn_cfg_t             ctl_cfg_o
);

  logic axil_regs_wr_valid;
  logic [AXIL_ADDR_W-1:0] axil_regs_wr_addr;
  logic [AXIL_DATA_W-1:0] axil_regs_wr_data;
  logic [3:0] axil_regs_wr_strb;
  logic regs_axil_wr_done;
  logic regs_axil_wr_error;
  logic axil_regs_rd_valid;
  logic [AXIL_ADDR_W-1:0] axil_regs_rd_addr;
  logic [AXIL_DATA_W-1:0] regs_axil_rd_data;
  logic regs_axil_rd_error;

  logic regs_burst_post;
  ssn_desc_t regs_burst_desc;
  logic burst_regs_post_done;
  logic burst_regs_post_field;
  logic burst_regs_post_full;
  logic burst_regs_post_credit;
  logic regs_burst_pop;
  logic burst_regs_pop_empty;
  logic burst_regs_cpl_valid;
  ssn_cpl_t burst_regs_cpl;
  logic regs_burst_abort;
  logic [SEQ_W-1:0] regs_burst_abort_seq;
  abort_e burst_regs_abort_result;
  logic burst_track_abort;
  logic [COUNT_W-1:0] burst_regs_queued;
  logic [COUNT_W-1:0] burst_regs_outstanding;
  logic [COUNT_W-1:0] burst_regs_waiting;
  logic [SEQ_W-1:0] burst_regs_last_seq;
  logic [SEQ_W-1:0] burst_track_head_seq;
  logic [SEQ_W-1:0] burst_track_done_seq;
  logic burst_regs_cpl_write;
  ssn_flags_t burst_regs_cpl_flags;
  logic [TIME_W-1:0] track_burst_t_done;
  logic track_burst_aborted;
  logic track_burst_timeout;

  logic regs_coef_bank;
  logic regs_coef_write;
  logic [COEF_ADDR_W-1:0] regs_coef_addr;
  logic [31:0] regs_coef_data;
  logic coef_regs_write_refused;
  logic regs_coef_commit;
  logic [SET_W-1:0] regs_coef_commit_set;
  logic [1:0] regs_coef_commit_lookahead;
  logic coef_regs_commit_refused;
  logic [15:0] coef_regs_status;

  // The sample pulse is implied by the time stamp, which changes only with it
  wire unused_sample;
  assign unused_sample = ingress_ctl_sample_i;

  // Ingress inputs, registered on entry
  ssn_time_t ingress_time_q;
  logic ingress_overrun_q;
  logic ingress_skew_q;
  logic ingress_slot_fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingress_time_q <= '0;
      ingress_overrun_q <= 1'b0;
      ingress_skew_q <= 1'b0;
      ingress_slot_fault_q <= 1'b0;
    end else begin
      ingress_time_q <= ingress_ctl_time_i;
      ingress_overrun_q <= ingress_ctl_overrun_i;
      ingress_skew_q <= ingress_ctl_skew_i;
      ingress_slot_fault_q <= ingress_ctl_slot_fault_i;
    end
  end

  ssn_ctl_axil u_axil (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s_axil_awvalid_i    (s_axil_awvalid_i),
      .s_axil_awready_o    (s_axil_awready_o),
      .s_axil_awaddr_i     (s_axil_awaddr_i),
      .s_axil_awprot_i     (s_axil_awprot_i),
      .s_axil_wvalid_i     (s_axil_wvalid_i),
      .s_axil_wready_o     (s_axil_wready_o),
      .s_axil_wdata_i      (s_axil_wdata_i),
      .s_axil_wstrb_i      (s_axil_wstrb_i),
      .s_axil_bvalid_o     (s_axil_bvalid_o),
      .s_axil_bready_i     (s_axil_bready_i),
      .s_axil_bresp_o      (s_axil_bresp_o),
      .s_axil_arvalid_i    (s_axil_arvalid_i),
      .s_axil_arready_o    (s_axil_arready_o),
      .s_axil_araddr_i     (s_axil_araddr_i),
      .s_axil_arprot_i     (s_axil_arprot_i),
      .s_axil_rvalid_o     (s_axil_rvalid_o),
      .s_axil_rready_i     (s_axil_rready_i),
      .s_axil_rdata_o      (s_axil_rdata_o),
      .s_axil_rresp_o      (s_axil_rresp_o),
      .axil_regs_wr_valid_o(axil_regs_wr_valid),
      .axil_regs_wr_addr_o (axil_regs_wr_addr),
      .axil_regs_wr_data_o (axil_regs_wr_data),
      .axil_regs_wr_strb_o (axil_regs_wr_strb),
      .regs_axil_wr_done_i (regs_axil_wr_done),
      .regs_axil_wr_error_i(regs_axil_wr_error),
      .axil_regs_rd_valid_o(axil_regs_rd_valid),
      .axil_regs_rd_addr_o (axil_regs_rd_addr),
      .regs_axil_rd_data_i (regs_axil_rd_data),
      .regs_axil_rd_error_i(regs_axil_rd_error)
  );

  ssn_ctl_regs #(
      .NANT        (NANT),
      .LLR_W       (LLR_W),
      .LANES       (LANES),
      .DESC_DEPTH  (DESC_DEPTH),
      .SOFT_ENTRIES(SOFT_ENTRIES)
  ) u_regs (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .axil_regs_wr_valid_i        (axil_regs_wr_valid),
      .axil_regs_wr_addr_i         (axil_regs_wr_addr),
      .axil_regs_wr_data_i         (axil_regs_wr_data),
      .axil_regs_wr_strb_i         (axil_regs_wr_strb),
      .regs_axil_wr_done_o         (regs_axil_wr_done),
      .regs_axil_wr_error_o        (regs_axil_wr_error),
      .axil_regs_rd_valid_i        (axil_regs_rd_valid),
      .axil_regs_rd_addr_i         (axil_regs_rd_addr),
      .regs_axil_rd_data_o         (regs_axil_rd_data),
      .regs_axil_rd_error_o        (regs_axil_rd_error),
      .regs_burst_post_o           (regs_burst_post),
      .regs_burst_desc_o           (regs_burst_desc),
      .burst_regs_post_done_i      (burst_regs_post_done),
      .burst_regs_post_field_i     (burst_regs_post_field),
      .burst_regs_post_full_i      (burst_regs_post_full),
      .burst_regs_post_credit_i    (burst_regs_post_credit),
      .regs_burst_pop_o            (regs_burst_pop),
      .burst_regs_pop_empty_i      (burst_regs_pop_empty),
      .burst_regs_cpl_valid_i      (burst_regs_cpl_valid),
      .burst_regs_cpl_i            (burst_regs_cpl),
      .regs_burst_abort_o          (regs_burst_abort),
      .regs_burst_abort_seq_o      (regs_burst_abort_seq),
      .burst_regs_abort_result_i   (burst_regs_abort_result),
      .burst_regs_queued_i         (burst_regs_queued),
      .burst_regs_outstanding_i    (burst_regs_outstanding),
      .burst_regs_waiting_i        (burst_regs_waiting),
      .burst_regs_last_seq_i       (burst_regs_last_seq),
      .burst_regs_cpl_write_i      (burst_regs_cpl_write),
      .burst_regs_cpl_flags_i      (burst_regs_cpl_flags),
      .regs_coef_bank_o            (regs_coef_bank),
      .regs_coef_write_o           (regs_coef_write),
      .regs_coef_addr_o            (regs_coef_addr),
      .regs_coef_data_o            (regs_coef_data),
      .coef_regs_write_refused_i   (coef_regs_write_refused),
      .regs_coef_commit_o          (regs_coef_commit),
      .regs_coef_commit_set_o      (regs_coef_commit_set),
      .regs_coef_commit_lookahead_o(regs_coef_commit_lookahead),
      .coef_regs_commit_refused_i  (coef_regs_commit_refused),
      .coef_regs_status_i          (coef_regs_status),
      .ingress_ctl_time_i          (ingress_time_q),
      .ingress_ctl_overrun_i       (ingress_overrun_q),
      .ingress_ctl_skew_i          (ingress_skew_q),
      .ingress_ctl_slot_fault_i    (ingress_slot_fault_q),
      .ctl_cfg_o                   (ctl_cfg_o),
      .irq_o                       (irq_o)
  );

  ssn_ctl_burst #(
      .NANT        (NANT),
      .LANES       (LANES),
      .DESC_DEPTH  (DESC_DEPTH),
      .SOFT_ENTRIES(SOFT_ENTRIES)
  ) u_burst (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .regs_burst_post_i        (regs_burst_post),
      .regs_burst_desc_i        (regs_burst_desc),
      .burst_regs_post_done_o   (burst_regs_post_done),
      .burst_regs_post_field_o  (burst_regs_post_field),
      .burst_regs_post_full_o   (burst_regs_post_full),
      .burst_regs_post_credit_o (burst_regs_post_credit),
      .regs_burst_pop_i         (regs_burst_pop),
      .burst_regs_pop_empty_o   (burst_regs_pop_empty),
      .burst_regs_cpl_valid_o   (burst_regs_cpl_valid),
      .burst_regs_cpl_o         (burst_regs_cpl),
      .regs_burst_abort_i       (regs_burst_abort),
      .regs_burst_abort_seq_i   (regs_burst_abort_seq),
      .burst_regs_abort_result_o(burst_regs_abort_result),
      .burst_track_abort_o      (burst_track_abort),
      .burst_regs_queued_o      (burst_regs_queued),
      .burst_regs_outstanding_o (burst_regs_outstanding),
      .burst_regs_waiting_o     (burst_regs_waiting),
      .burst_regs_last_seq_o    (burst_regs_last_seq),
      .burst_track_head_seq_o   (burst_track_head_seq),
      .burst_track_done_seq_o   (burst_track_done_seq),
      .burst_regs_cpl_write_o   (burst_regs_cpl_write),
      .burst_regs_cpl_flags_o   (burst_regs_cpl_flags),
      .ctl_sync_valid_o         (ctl_sync_valid_o),
      .ctl_sync_ready_i         (ctl_sync_ready_i),
      .ctl_sync_burst_o         (ctl_sync_burst_o),
      .out_ctl_valid_i          (out_ctl_valid_i),
      .out_ctl_burst_i          (out_ctl_burst_i),
      .track_burst_t_done_i     (track_burst_t_done),
      .track_burst_aborted_i    (track_burst_aborted),
      .track_burst_timeout_i    (track_burst_timeout)
  );

  ssn_ctl_track #(
      .DESC_DEPTH(DESC_DEPTH)
  ) u_track (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .ingress_ctl_time_i       (ingress_time_q),
      .sync_ctl_sched_valid_i   (sync_ctl_sched_valid_i),
      .sync_ctl_sched_seq_i     (sync_ctl_sched_seq_i),
      .sync_ctl_sched_last_i    (sync_ctl_sched_last_i),
      .regs_track_timeout_i     (ctl_cfg_o.timeout),
      .burst_track_head_seq_i   (burst_track_head_seq),
      .burst_track_done_seq_i   (burst_track_done_seq),
      .burst_track_abort_i      (burst_track_abort),
      .burst_track_abort_seq_i  (regs_burst_abort_seq),
      .out_ctl_valid_i          (out_ctl_valid_i),
      .out_ctl_seq_i            (out_ctl_burst_i.seq),
      .ingress_ctl_overrun_i    (ingress_ctl_overrun_i),
      .ingress_ctl_overrun_seq_i(ingress_ctl_overrun_seq_i),
      .track_burst_t_done_o     (track_burst_t_done),
      .track_burst_aborted_o    (track_burst_aborted),
      .track_burst_timeout_o    (track_burst_timeout),
      .ctl_kill_o               (ctl_kill_o),
      .ctl_drop_o               (ctl_drop_o)
  );

  ssn_ctl_coef u_coef (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .regs_coef_bank_i            (regs_coef_bank),
      .regs_coef_write_i           (regs_coef_write),
      .regs_coef_addr_i            (regs_coef_addr),
      .regs_coef_data_i            (regs_coef_data),
      .coef_regs_write_refused_o   (coef_regs_write_refused),
      .regs_coef_commit_i          (regs_coef_commit),
      .regs_coef_commit_set_i      (regs_coef_commit_set),
      .regs_coef_commit_lookahead_i(regs_coef_commit_lookahead),
      .coef_regs_commit_refused_o  (coef_regs_commit_refused),
      .coef_regs_status_o          (coef_regs_status),
      .sync_ctl_bind_valid_i       (sync_ctl_bind_valid_i),
      .sync_ctl_bind_set_i         (sync_ctl_bind_set_i),
      .ctl_sync_bind_ok_o          (ctl_sync_bind_ok_o),
      .ctl_sync_bind_bank_o        (ctl_sync_bind_bank_o),
      .chest_ctl_release_valid_i   (chest_ctl_release_valid_i),
      .chest_ctl_release_bank_i    (chest_ctl_release_bank_i),
      .ctl_chest_coef_we_o         (ctl_chest_coef_we_o),
      .ctl_chest_coef_bank_o       (ctl_chest_coef_bank_o),
      .ctl_chest_coef_addr_o       (ctl_chest_coef_addr_o),
      .ctl_chest_coef_data_o       (ctl_chest_coef_data_o),
      .ctl_chest_lookahead_o       (ctl_chest_lookahead_o)
  );

endmodule
