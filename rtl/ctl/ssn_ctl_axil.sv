// AXI4-Lite slave front end. It raises awready and wready together one cycle
// after it sees both valids with no write outstanding, and arready one cycle
// after arvalid with no read data waiting, so every ready and response comes
// from a flop. The register side gets one-cycle request pulses and answers a
// read in the accepting cycle and a write then or later.
module ssn_ctl_axil
  import ssn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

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

    output logic                   axil_regs_wr_valid_o,
    output logic [AXIL_ADDR_W-1:0] axil_regs_wr_addr_o,
    output logic [AXIL_DATA_W-1:0] axil_regs_wr_data_o,
    output logic [            3:0] axil_regs_wr_strb_o,
    input  logic                   regs_axil_wr_done_i,
    input  logic                   regs_axil_wr_error_i,
    output logic                   axil_regs_rd_valid_o,
    output logic [AXIL_ADDR_W-1:0] axil_regs_rd_addr_o,
    input  logic [AXIL_DATA_W-1:0] regs_axil_rd_data_i,
    input  logic                   regs_axil_rd_error_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic wr_ready_q;
  logic wr_busy_q;
  logic wr_accept;
  logic [AXIL_ADDR_W-1:0] wr_addr_q;
  logic [AXIL_DATA_W-1:0] wr_data_q;
  logic [3:0] wr_strb_q;
  logic bvalid_q;
  logic [1:0] bresp_q;

  logic rd_ready_q;
  logic rd_accept;
  logic [AXIL_ADDR_W-1:0] rd_addr_q;
  logic rvalid_q;
  logic [AXIL_DATA_W-1:0] rdata_q;
  logic [1:0] rresp_q;

  wire [5:0] unused_prot;
  assign unused_prot = {s_axil_awprot_i, s_axil_arprot_i};

  // Write channel
  assign wr_accept   = wr_ready_q && s_axil_awvalid_i && s_axil_wvalid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ready_q <= 1'b0;
      wr_busy_q  <= 1'b0;
      bvalid_q   <= 1'b0;
      bresp_q    <= RESP_OKAY;
    end else begin
      wr_ready_q <= !wr_ready_q && !wr_busy_q && s_axil_awvalid_i && s_axil_wvalid_i;
      if (wr_accept) begin
        wr_busy_q <= 1'b1;
      end else if (bvalid_q && s_axil_bready_i) begin
        wr_busy_q <= 1'b0;
      end
      if (regs_axil_wr_done_i) begin
        bvalid_q <= 1'b1;
        bresp_q  <= regs_axil_wr_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!wr_ready_q && !wr_busy_q && s_axil_awvalid_i && s_axil_wvalid_i) begin
      wr_addr_q <= s_axil_awaddr_i;
      wr_data_q <= s_axil_wdata_i;
      wr_strb_q <= s_axil_wstrb_i;
    end
  end

  // Read channel
  assign rd_accept = rd_ready_q && s_axil_arvalid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ready_q <= 1'b0;
      rvalid_q   <= 1'b0;
      rresp_q    <= RESP_OKAY;
      rdata_q    <= '0;
    end else begin
      rd_ready_q <= !rd_ready_q && !rvalid_q && s_axil_arvalid_i;
      if (rd_accept) begin
        rvalid_q <= 1'b1;
        rdata_q  <= regs_axil_rd_data_i;
        rresp_q  <= regs_axil_rd_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rd_ready_q && !rvalid_q && s_axil_arvalid_i) begin
      rd_addr_q <= s_axil_araddr_i;
    end
  end

  assign s_axil_awready_o = wr_ready_q;
  assign s_axil_wready_o = wr_ready_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;
  assign s_axil_arready_o = rd_ready_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o = rdata_q;
  assign s_axil_rresp_o = rresp_q;

  assign axil_regs_wr_valid_o = wr_accept;
  assign axil_regs_wr_addr_o = wr_addr_q;
  assign axil_regs_wr_data_o = wr_data_q;
  assign axil_regs_wr_strb_o = wr_strb_q;
  assign axil_regs_rd_valid_o = rd_accept;
  assign axil_regs_rd_addr_o = rd_addr_q;

endmodule
