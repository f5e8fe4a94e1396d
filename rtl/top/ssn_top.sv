// Susono-OFDM burst receiver: eleven units on one clock, linked by valid/ready streams
module ssn_top
  import ssn_pkg::*;
#(
    parameter int unsigned NANT = 2,
    parameter int unsigned LLR_W = 6,
    parameter int unsigned LANES = 384,
    parameter int unsigned DESC_DEPTH = 16,
    parameter int unsigned SOFT_ENTRIES = 8,
    localparam int unsigned NPIPE = (NANT + 1) / 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Antenna sample ports
    input  logic [NANT-1:0]       s_axis_ant_tvalid_i,
    output logic [NANT-1:0]       s_axis_ant_tready_o,
    input  logic [NANT-1:0][31:0] s_axis_ant_tdata_i,
    input  logic [NANT-1:0]       s_axis_ant_tuser_i,

    // Control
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

    // Payload
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic [AXIS_DATA_W-1:0] m_axis_tdata_o,
    output logic [AXIS_KEEP_W-1:0] m_axis_tkeep_o,
    output logic                   m_axis_tlast_o,
    output ssn_axis_user_t         m_axis_tuser_o,

    output logic irq_o
);

  // Settings, kill and drop bits
  ssn_cfg_t ctl_cfg;
  logic [SEQ_N-1:0] ctl_kill;
  logic [SEQ_N-1:0] ctl_drop;

  // Ingress to sync and ctl
  logic ingress_sync_valid;
  ssn_iq_t [NANT-1:0] ingress_sync_sample;
  ssn_time_t ingress_sync_time;
  ssn_time_t ingress_ctl_time;
  logic ingress_ctl_sample;
  logic ingress_ctl_overrun;
  logic [SEQ_W-1:0] ingress_ctl_overrun_seq;
  logic ingress_ctl_skew;
  logic ingress_ctl_slot_fault;

  // Descriptors, binding and schedule
  logic ctl_sync_valid;
  logic ctl_sync_ready;
  ssn_burst_t ctl_sync_burst;
  logic sync_ctl_bind_valid;
  logic [SET_W-1:0] sync_ctl_bind_set;
  logic ctl_sync_bind_ok;
  logic ctl_sync_bind_bank;
  logic sync_ctl_sched_valid;
  logic [SEQ_W-1:0] sync_ctl_sched_seq;
  logic [TIME_W-1:0] sync_ctl_sched_last;

  // Burst start to the feeders
  logic sync_ingress_valid;
  logic sync_ingress_ready;
  ssn_burst_t sync_ingress_burst;

  // Feeders to FFT pipelines
  logic [NPIPE-1:0] ingress_fft_valid;
  logic [NPIPE-1:0] ingress_fft_ready;
  ssn_feed_t [NPIPE-1:0] ingress_fft_beat;

  // FFT to pilot
  logic fft_pilot_valid;
  logic fft_pilot_ready;
  ssn_bin_t fft_pilot_beat;

  // Symbol ring
  logic eq_fft_ring_rd_en;
  logic [RING_SLOT_W-1:0] eq_fft_ring_rd_slot;
  logic [PAIR_W-1:0] eq_fft_ring_rd_pair;
  ssn_iq_t [NANT-1:0][1:0] fft_eq_ring_rd_data;
  logic eq_fft_ring_free_valid;
  logic [RING_SLOT_W-1:0] eq_fft_ring_free_slot;

  // Pilot to chest
  logic pilot_chest_valid;
  logic pilot_chest_ready;
  ssn_pilot_t pilot_chest_beat;

  // Chest to eq, coefficients
  logic chest_eq_valid;
  logic chest_eq_ready;
  ssn_chest_t chest_eq_beat;
  ssn_iq_t [NANT-1:0][1:0] chest_eq_h;
  ssn_iq_t chest_eq_h_array[NANT][2];
  logic chest_ctl_release_valid;
  logic chest_ctl_release_bank;
  logic ctl_chest_coef_we;
  logic ctl_chest_coef_bank;
  logic [COEF_ADDR_W-1:0] ctl_chest_coef_addr;
  logic [31:0] ctl_chest_coef_data;
  logic [BANKS-1:0][1:0] ctl_chest_lookahead;

  // Eq to demap
  logic eq_demap_valid;
  logic eq_demap_ready;
  ssn_eqout_t eq_demap_beat;

  // Demap to deint
  logic demap_deint_valid;
  logic demap_deint_ready;
  ssn_llr_t demap_deint_beat;
  logic signed [1:0][QM_MAX-1:0][LLR_W-1:0] demap_deint_llr;

  // Deint to ldpc, column pool
  logic deint_ldpc_valid;
  logic deint_ldpc_ready;
  ssn_group_t deint_ldpc_beat;
  logic ldpc_deint_rd_valid;
  logic ldpc_deint_rd_ready;
  logic [POOL_COL_W-1:0] ldpc_deint_rd_col;
  logic [LANES-1:0][LLR_W-1:0] deint_ldpc_rd_data;
  logic ldpc_deint_free_valid;
  logic [COL_W-1:0] ldpc_deint_free_cols;

  // Ldpc to out
  logic ldpc_out_valid;
  logic ldpc_out_ready;
  ssn_hard_t ldpc_out_beat;
  logic [LANES-1:0] ldpc_out_bits;

  // Trailers
  logic out_ctl_valid;
  ssn_burst_t out_ctl_burst;

  ssn_ctl #(
      .NANT(NANT),
      .LLR_W(LLR_W),
      .LANES(LANES),
      .DESC_DEPTH(DESC_DEPTH),
      .SOFT_ENTRIES(SOFT_ENTRIES)
  ) u_ctl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i(s_axil_awaddr_i),
      .s_axil_awprot_i(s_axil_awprot_i),
      .s_axil_wvalid_i(s_axil_wvalid_i),
      .s_axil_wready_o(s_axil_wready_o),
      .s_axil_wdata_i(s_axil_wdata_i),
      .s_axil_wstrb_i(s_axil_wstrb_i),
      .s_axil_bvalid_o(s_axil_bvalid_o),
      .s_axil_bready_i(s_axil_bready_i),
      .s_axil_bresp_o(s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i(s_axil_araddr_i),
      .s_axil_arprot_i(s_axil_arprot_i),
      .s_axil_rvalid_o(s_axil_rvalid_o),
      .s_axil_rready_i(s_axil_rready_i),
      .s_axil_rdata_o(s_axil_rdata_o),
      .s_axil_rresp_o(s_axil_rresp_o),
      .irq_o(irq_o),
      .ingress_ctl_time_i(ingress_ctl_time),
      .ingress_ctl_sample_i(ingress_ctl_sample),
      .ingress_ctl_overrun_i(ingress_ctl_overrun),
      .ingress_ctl_overrun_seq_i(ingress_ctl_overrun_seq),
      .ingress_ctl_skew_i(ingress_ctl_skew),
      .ingress_ctl_slot_fault_i(ingress_ctl_slot_fault),
      .ctl_sync_valid_o(ctl_sync_valid),
      .ctl_sync_ready_i(ctl_sync_ready),
      .ctl_sync_burst_o(ctl_sync_burst),
      .sync_ctl_bind_valid_i(sync_ctl_bind_valid),
      .sync_ctl_bind_set_i(sync_ctl_bind_set),
      .ctl_sync_bind_ok_o(ctl_sync_bind_ok),
      .ctl_sync_bind_bank_o(ctl_sync_bind_bank),
      .sync_ctl_sched_valid_i(sync_ctl_sched_valid),
      .sync_ctl_sched_seq_i(sync_ctl_sched_seq),
      .sync_ctl_sched_last_i(sync_ctl_sched_last),
      .chest_ctl_release_valid_i(chest_ctl_release_valid),
      .chest_ctl_release_bank_i(chest_ctl_release_bank),
      .ctl_chest_coef_we_o(ctl_chest_coef_we),
      .ctl_chest_coef_bank_o(ctl_chest_coef_bank),
      .ctl_chest_coef_addr_o(ctl_chest_coef_addr),
      .ctl_chest_coef_data_o(ctl_chest_coef_data),
      .ctl_chest_lookahead_o(ctl_chest_lookahead),
      .out_ctl_valid_i(out_ctl_valid),
      .out_ctl_burst_i(out_ctl_burst),
      .ctl_kill_o(ctl_kill),
      .ctl_drop_o(ctl_drop),
      .ctl_cfg_o(ctl_cfg)
  );

  ssn_ingress #(
      .NANT(NANT)
  ) u_ingress (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_axis_ant_tvalid_i(s_axis_ant_tvalid_i),
      .s_axis_ant_tready_o(s_axis_ant_tready_o),
      .s_axis_ant_tdata_i(s_axis_ant_tdata_i),
      .s_axis_ant_tuser_i(s_axis_ant_tuser_i),
      .ingress_sync_valid_o(ingress_sync_valid),
      .ingress_sync_sample_o(ingress_sync_sample),
      .ingress_sync_time_o(ingress_sync_time),
      .ingress_ctl_time_o(ingress_ctl_time),
      .ingress_ctl_sample_o(ingress_ctl_sample),
      .ingress_ctl_overrun_o(ingress_ctl_overrun),
      .ingress_ctl_overrun_seq_o(ingress_ctl_overrun_seq),
      .ingress_ctl_skew_o(ingress_ctl_skew),
      .ingress_ctl_slot_fault_o(ingress_ctl_slot_fault),
      .sync_ingress_valid_i(sync_ingress_valid),
      .sync_ingress_ready_o(sync_ingress_ready),
      .sync_ingress_burst_i(sync_ingress_burst),
      .ingress_fft_valid_o(ingress_fft_valid),
      .ingress_fft_ready_i(ingress_fft_ready),
      .ingress_fft_beat_o(ingress_fft_beat),
      .ctl_cfg_i(ctl_cfg),
      .ctl_kill_i(ctl_kill)
  );

  ssn_sync #(
      .NANT(NANT)
  ) u_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ingress_sync_valid_i(ingress_sync_valid),
      .ingress_sync_sample_i(ingress_sync_sample),
      .ingress_sync_time_i(ingress_sync_time),
      .ctl_sync_valid_i(ctl_sync_valid),
      .ctl_sync_ready_o(ctl_sync_ready),
      .ctl_sync_burst_i(ctl_sync_burst),
      .sync_ctl_bind_valid_o(sync_ctl_bind_valid),
      .sync_ctl_bind_set_o(sync_ctl_bind_set),
      .ctl_sync_bind_ok_i(ctl_sync_bind_ok),
      .ctl_sync_bind_bank_i(ctl_sync_bind_bank),
      .sync_ctl_sched_valid_o(sync_ctl_sched_valid),
      .sync_ctl_sched_seq_o(sync_ctl_sched_seq),
      .sync_ctl_sched_last_o(sync_ctl_sched_last),
      .sync_ingress_valid_o(sync_ingress_valid),
      .sync_ingress_ready_i(sync_ingress_ready),
      .sync_ingress_burst_o(sync_ingress_burst),
      .ctl_cfg_i(ctl_cfg),
      .ctl_kill_i(ctl_kill)
  );

  ssn_fft #(
      .NANT(NANT)
  ) u_fft (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ingress_fft_valid_i(ingress_fft_valid),
      .ingress_fft_ready_o(ingress_fft_ready),
      .ingress_fft_beat_i(ingress_fft_beat),
      .fft_pilot_valid_o(fft_pilot_valid),
      .fft_pilot_ready_i(fft_pilot_ready),
      .fft_pilot_beat_o(fft_pilot_beat),
      .eq_fft_ring_rd_en_i(eq_fft_ring_rd_en),
      .eq_fft_ring_rd_slot_i(eq_fft_ring_rd_slot),
      .eq_fft_ring_rd_pair_i(eq_fft_ring_rd_pair),
      .fft_eq_ring_rd_data_o(fft_eq_ring_rd_data),
      .eq_fft_ring_free_valid_i(eq_fft_ring_free_valid),
      .eq_fft_ring_free_slot_i(eq_fft_ring_free_slot),
      .ctl_cfg_i(ctl_cfg),
      .ctl_kill_i(ctl_kill)
  );

  ssn_pilot #(
      .NANT(NANT)
  ) u_pilot (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fft_pilot_valid_i(fft_pilot_valid),
      .fft_pilot_ready_o(fft_pilot_ready),
      .fft_pilot_beat_i(fft_pilot_beat),
      .pilot_chest_valid_o(pilot_chest_valid),
      .pilot_chest_ready_i(pilot_chest_ready),
      .pilot_chest_beat_o(pilot_chest_beat),
      .ctl_kill_i(ctl_kill)
  );

  ssn_chest #(
      .NANT(NANT)
  ) u_chest (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pilot_chest_valid_i(pilot_chest_valid),
      .pilot_chest_ready_o(pilot_chest_ready),
      .pilot_chest_beat_i(pilot_chest_beat),
      .chest_eq_valid_o(chest_eq_valid),
      .chest_eq_ready_i(chest_eq_ready),
      .chest_eq_beat_o(chest_eq_beat),
      .chest_eq_h_o(chest_eq_h_array),
      .chest_ctl_release_valid_o(chest_ctl_release_valid),
      .chest_ctl_release_bank_o(chest_ctl_release_bank),
      .ctl_chest_coef_we_i(ctl_chest_coef_we),
      .ctl_chest_coef_bank_i(ctl_chest_coef_bank),
      .ctl_chest_coef_addr_i(ctl_chest_coef_addr),
      .ctl_chest_coef_data_i(ctl_chest_coef_data),
      .ctl_chest_lookahead_i(ctl_chest_lookahead),
      .ctl_kill_i(ctl_kill)
  );

  // Estimates leave the chest as an unpacked array
  for (genvar a = 0; a < NANT; a++) begin : g_chest_h
    assign chest_eq_h[a][0] = chest_eq_h_array[a][0];
    assign chest_eq_h[a][1] = chest_eq_h_array[a][1];
  end

  ssn_eq #(
      .NANT(NANT)
  ) u_eq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .chest_eq_valid_i(chest_eq_valid),
      .chest_eq_ready_o(chest_eq_ready),
      .chest_eq_beat_i(chest_eq_beat),
      .chest_eq_h_i(chest_eq_h),
      .eq_fft_ring_rd_en_o(eq_fft_ring_rd_en),
      .eq_fft_ring_rd_slot_o(eq_fft_ring_rd_slot),
      .eq_fft_ring_rd_pair_o(eq_fft_ring_rd_pair),
      .fft_eq_ring_rd_data_i(fft_eq_ring_rd_data),
      .eq_fft_ring_free_valid_o(eq_fft_ring_free_valid),
      .eq_fft_ring_free_slot_o(eq_fft_ring_free_slot),
      .eq_demap_valid_o(eq_demap_valid),
      .eq_demap_ready_i(eq_demap_ready),
      .eq_demap_beat_o(eq_demap_beat),
      .ctl_kill_i(ctl_kill)
  );

  ssn_demap #(
      .LLR_W(LLR_W)
  ) u_demap (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .eq_demap_valid_i(eq_demap_valid),
      .eq_demap_ready_o(eq_demap_ready),
      .eq_demap_beat_i(eq_demap_beat),
      .demap_deint_valid_o(demap_deint_valid),
      .demap_deint_ready_i(demap_deint_ready),
      .demap_deint_beat_o(demap_deint_beat),
      .demap_deint_llr_o(demap_deint_llr),
      .ctl_kill_i(ctl_kill)
  );

  ssn_deint #(
      .LANES(LANES),
      .LLR_W(LLR_W)
  ) u_deint (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .demap_deint_valid_i(demap_deint_valid),
      .demap_deint_ready_o(demap_deint_ready),
      .demap_deint_beat_i(demap_deint_beat),
      .demap_deint_llr_i(demap_deint_llr),
      .deint_ldpc_valid_o(deint_ldpc_valid),
      .deint_ldpc_ready_i(deint_ldpc_ready),
      .deint_ldpc_beat_o(deint_ldpc_beat),
      .ldpc_deint_rd_valid_i(ldpc_deint_rd_valid),
      .ldpc_deint_rd_ready_o(ldpc_deint_rd_ready),
      .ldpc_deint_rd_col_i(ldpc_deint_rd_col),
      .deint_ldpc_rd_data_o(deint_ldpc_rd_data),
      .ldpc_deint_free_valid_i(ldpc_deint_free_valid),
      .ldpc_deint_free_cols_i(ldpc_deint_free_cols),
      .ctl_kill_i(ctl_kill)
  );

  ssn_ldpc #(
      .LANES(LANES),
      .LLR_W(LLR_W),
      .SOFT_ENTRIES(SOFT_ENTRIES)
  ) u_ldpc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .deint_ldpc_valid_i(deint_ldpc_valid),
      .deint_ldpc_ready_o(deint_ldpc_ready),
      .deint_ldpc_beat_i(deint_ldpc_beat),
      .ldpc_deint_rd_valid_o(ldpc_deint_rd_valid),
      .ldpc_deint_rd_ready_i(ldpc_deint_rd_ready),
      .ldpc_deint_rd_col_o(ldpc_deint_rd_col),
      .deint_ldpc_rd_data_i(deint_ldpc_rd_data),
      .ldpc_deint_free_valid_o(ldpc_deint_free_valid),
      .ldpc_deint_free_cols_o(ldpc_deint_free_cols),
      .ldpc_out_valid_o(ldpc_out_valid),
      .ldpc_out_ready_i(ldpc_out_ready),
      .ldpc_out_beat_o(ldpc_out_beat),
      .ldpc_out_bits_o(ldpc_out_bits),
      .ctl_kill_i(ctl_kill),
      .ctl_drop_i(ctl_drop)
  );

  ssn_out #(
      .LANES(LANES)
  ) u_out (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ldpc_out_valid_i(ldpc_out_valid),
      .ldpc_out_ready_o(ldpc_out_ready),
      .ldpc_out_beat_i(ldpc_out_beat),
      .ldpc_out_bits_i(ldpc_out_bits),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o(m_axis_tdata_o),
      .m_axis_tkeep_o(m_axis_tkeep_o),
      .m_axis_tlast_o(m_axis_tlast_o),
      .m_axis_tuser_o(m_axis_tuser_o),
      .out_ctl_valid_o(out_ctl_valid),
      .out_ctl_burst_o(out_ctl_burst),
      .ctl_kill_i(ctl_kill)
  );

endmodule
