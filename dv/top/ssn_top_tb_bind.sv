// Testbench monitors inside ssn_top
bind ssn_top ssn_top_tb_lat #(
    .NANT(NANT)
) u_tb_lat (
    .clk_i              (clk_i),
    .s_axis_ant_tvalid_i(s_axis_ant_tvalid_i),
    .demap_deint_valid  (demap_deint_valid),
    .demap_deint_ready  (demap_deint_ready),
    .demap_deint_beat   (demap_deint_beat),
    .out_ctl_valid      (out_ctl_valid),
    .out_ctl_burst      (out_ctl_burst),
    .irq_o              (irq_o)
);

bind ssn_top ssn_top_tb_chk #(
    .NANT(NANT)
) u_tb_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .s_axis_ant_tready_o(s_axis_ant_tready_o),
    .s_axil_awvalid_i   (s_axil_awvalid_i),
    .s_axil_awready_o   (s_axil_awready_o),
    .s_axil_awaddr_i    (s_axil_awaddr_i),
    .s_axil_wvalid_i    (s_axil_wvalid_i),
    .s_axil_wready_o    (s_axil_wready_o),
    .s_axil_wdata_i     (s_axil_wdata_i),
    .s_axil_wstrb_i     (s_axil_wstrb_i),
    .s_axil_bvalid_o    (s_axil_bvalid_o),
    .s_axil_bready_i    (s_axil_bready_i),
    .s_axil_bresp_o     (s_axil_bresp_o),
    .s_axil_arvalid_i   (s_axil_arvalid_i),
    .s_axil_arready_o   (s_axil_arready_o),
    .s_axil_araddr_i    (s_axil_araddr_i),
    .s_axil_rvalid_o    (s_axil_rvalid_o),
    .s_axil_rready_i    (s_axil_rready_i),
    .s_axil_rdata_o     (s_axil_rdata_o),
    .s_axil_rresp_o     (s_axil_rresp_o),
    .m_axis_tvalid_o    (m_axis_tvalid_o),
    .m_axis_tready_i    (m_axis_tready_i),
    .m_axis_tdata_o     (m_axis_tdata_o),
    .m_axis_tkeep_o     (m_axis_tkeep_o),
    .m_axis_tlast_o     (m_axis_tlast_o),
    .m_axis_tuser_o     (m_axis_tuser_o),
    .irq_o              (irq_o)
);

bind ssn_top ssn_top_tb_evm u_tb_evm (
    .clk_i         (clk_i),
    .eq_demap_valid(eq_demap_valid),
    .eq_demap_ready(eq_demap_ready),
    .eq_demap_beat (eq_demap_beat),
    .ctl_kill      (ctl_kill)
);
