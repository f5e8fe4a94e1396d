// Top-level testbench of ssn_top
module tb_top
  import ssn_pkg::*;
  import ssn_top_tb_pkg::*;
  import ssn_top_ctl_pkg::*;
#(
    parameter int unsigned NANT = 2,
    parameter int unsigned LLR_W = 6,
    parameter int unsigned LANES = 384,
    parameter int unsigned DESC_DEPTH = 16,
    parameter int unsigned SOFT_ENTRIES = 8
);

  logic clk = 1'b0;
  always #0.8695 clk = ~clk;

  ssn_top_tb_if pins (.clk(clk));

  // Protection bits are ignored by the block
  logic [2:0] prot;
  always @(posedge clk) prot <= 3'($urandom);

  // A netlist has its parameters built in
`ifdef SSN_NETLIST
  ssn_top u_dut (
`else
  ssn_top #(
      .NANT        (NANT),
      .LLR_W       (LLR_W),
      .LANES       (LANES),
      .DESC_DEPTH  (DESC_DEPTH),
      .SOFT_ENTRIES(SOFT_ENTRIES)
  ) u_dut (
`endif
      .clk_i              (clk),
      .rst_ni             (pins.rst_n),
      .s_axis_ant_tvalid_i(pins.ant_tvalid[NANT-1:0]),
      .s_axis_ant_tready_o(pins.ant_tready[NANT-1:0]),
      .s_axis_ant_tdata_i (pins.ant_tdata[NANT-1:0]),
      .s_axis_ant_tuser_i (pins.ant_tuser[NANT-1:0]),
      .s_axil_awvalid_i   (pins.awvalid),
      .s_axil_awready_o   (pins.awready),
      .s_axil_awaddr_i    (pins.awaddr),
      .s_axil_awprot_i    (prot),
      .s_axil_wvalid_i    (pins.wvalid),
      .s_axil_wready_o    (pins.wready),
      .s_axil_wdata_i     (pins.wdata),
      .s_axil_wstrb_i     (pins.wstrb),
      .s_axil_bvalid_o    (pins.bvalid),
      .s_axil_bready_i    (pins.bready),
      .s_axil_bresp_o     (pins.bresp),
      .s_axil_arvalid_i   (pins.arvalid),
      .s_axil_arready_o   (pins.arready),
      .s_axil_araddr_i    (pins.araddr),
      .s_axil_arprot_i    (prot),
      .s_axil_rvalid_o    (pins.rvalid),
      .s_axil_rready_i    (pins.rready),
      .s_axil_rdata_o     (pins.rdata),
      .s_axil_rresp_o     (pins.rresp),
      .m_axis_tvalid_o    (pins.m_tvalid),
      .m_axis_tready_i    (pins.m_tready),
      .m_axis_tdata_o     (pins.m_tdata),
      .m_axis_tkeep_o     (pins.m_tkeep),
      .m_axis_tlast_o     (pins.m_tlast),
      .m_axis_tuser_o     (pins.m_tuser),
      .irq_o              (pins.irq)
  );

  // Reset goes low just after time zero, so that every flop sees a falling
  // edge even when the simulator starts the signal at 0
  initial begin
    pins.rst_n = 1'b1;
    #0.1 pins.rst_n = 1'b0;
  end

  // Log mark: the runner fails a unique or priority violation after this line
  initial begin
    wait (pins.rst_n === 1'b0);
    wait (pins.rst_n === 1'b1);
    $display("FIRST RESET RELEASED");
  end

  // A control case (+case=NAME) runs in the same model as the other tests
  initial begin
    if ($test$plusargs("case=")) begin
      ctl_env env;
      env = new(pins, NANT, LLR_W, LANES, DESC_DEPTH, SOFT_ENTRIES);
      env.run();
    end else begin
      top_env env;
      env = new(pins, NANT, LLR_W, LANES, DESC_DEPTH, SOFT_ENTRIES);
      env.run();
    end
    $finish;
  end
endmodule
