// Handshake rules at the pins of ssn_top, bound into it
module ssn_top_tb_chk
  import ssn_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [NANT-1:0]        s_axis_ant_tready_o,
    input logic                   s_axil_awvalid_i,
    input logic                   s_axil_awready_o,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input logic                   s_axil_wvalid_i,
    input logic                   s_axil_wready_o,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
    input logic [            3:0] s_axil_wstrb_i,
    input logic                   s_axil_bvalid_o,
    input logic                   s_axil_bready_i,
    input logic [            1:0] s_axil_bresp_o,
    input logic                   s_axil_arvalid_i,
    input logic                   s_axil_arready_o,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input logic                   s_axil_rvalid_o,
    input logic                   s_axil_rready_i,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    input logic [            1:0] s_axil_rresp_o,
    input logic                   m_axis_tvalid_o,
    input logic                   m_axis_tready_i,
    input logic [AXIS_DATA_W-1:0] m_axis_tdata_o,
    input logic [AXIS_KEEP_W-1:0] m_axis_tkeep_o,
    input logic                   m_axis_tlast_o,
    input ssn_axis_user_t         m_axis_tuser_o,
    input logic                   irq_o
);

  // Manager side
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i && $stable(s_axil_awaddr_i));
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_wvalid_i && !s_axil_wready_o |=>
      s_axil_wvalid_i && $stable(s_axil_wdata_i) && $stable(s_axil_wstrb_i));
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i && $stable(s_axil_araddr_i));

  // Subordinate side
  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable(s_axil_bresp_o));
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_rvalid_o && !s_axil_rready_i |=>
      s_axil_rvalid_o && $stable(s_axil_rdata_o) && $stable(s_axil_rresp_o));
  a_b_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_bvalid_o |-> s_axil_bresp_o == 2'd0 || s_axil_bresp_o == 2'd2);
  a_r_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_rvalid_o |-> s_axil_rresp_o == 2'd0 || s_axil_rresp_o == 2'd2);

  // Address and data of a write are taken in one cycle
  a_aw_w_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s_axil_awvalid_i && s_axil_awready_o) == (s_axil_wvalid_i && s_axil_wready_o));

  // Acceptance and response timing. A post is answered after its decision,
  // four cycles after acceptance.
  logic write_open_q;
  logic read_open_q;
  logic aw_take;
  logic ar_take;
  logic b_take;
  logic r_take;
  logic post_take;

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign b_take = s_axil_bvalid_o && s_axil_bready_i;
  assign r_take = s_axil_rvalid_o && s_axil_rready_i;
  assign post_take = aw_take && s_axil_awaddr_i == REG_DESC_POST;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_open_q <= 1'b0;
      read_open_q <= 1'b0;
    end else begin
      write_open_q <= (write_open_q || aw_take) && !b_take;
      read_open_q <= (read_open_q || ar_take) && !r_take;
    end
  end

  a_w_ready_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axil_awready_o == s_axil_wready_o);
  a_aw_ready_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axil_awready_o |=> !s_axil_awready_o);
  a_ar_ready_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axil_arready_o |=> !s_axil_arready_o);

  // Ready follows a request seen in the cycle before, with no transfer open
  a_aw_ready_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_awready_o |-> $past(s_axil_awvalid_i && s_axil_wvalid_i && (!write_open_q || b_take)));
  a_ar_ready_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_arready_o |-> $past(s_axil_arvalid_i && (!read_open_q || r_take)));
  a_aw_ready_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_awvalid_i && s_axil_wvalid_i && !s_axil_awready_o && !write_open_q |=>
      s_axil_awready_o);
  a_ar_ready_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_arvalid_i && !s_axil_arready_o && !read_open_q |=> s_axil_arready_o);

  a_b_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_take && !post_take |=> s_axil_bvalid_o);
  a_b_post_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_take |=> !s_axil_bvalid_o [* 3] ##1 s_axil_bvalid_o);
  a_r_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_take |=> s_axil_rvalid_o);
  a_b_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(s_axil_bvalid_o) |-> $past(aw_take && !post_take) || $past(post_take, 4));
  a_r_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(s_axil_rvalid_o) |-> $past(ar_take));

  // Payload
  a_m_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tready_i |=>
      m_axis_tvalid_o && $stable(m_axis_tdata_o) && $stable(m_axis_tkeep_o) &&
      $stable(m_axis_tlast_o) && $stable(m_axis_tuser_o));
  a_m_keep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tlast_o |-> m_axis_tkeep_o == '1);
  // Control outputs are known from the first edge after reset ends, also in a
  // netlist that starts from X
  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({s_axis_ant_tready_o, s_axil_awready_o, s_axil_wready_o, s_axil_arready_o,
                   s_axil_bvalid_o, s_axil_rvalid_o, m_axis_tvalid_o, irq_o}));
  a_bresp_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_bvalid_o |-> !$isunknown(s_axil_bresp_o));
  a_rresp_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_rvalid_o |-> !$isunknown({s_axil_rresp_o, s_axil_rdata_o}));
  a_payload_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o |-> !$isunknown({m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o}));

  // Sample ports are never back-pressured, also in the first cycle after reset
  a_tready :
  assert property (@(posedge clk_i) rst_ni |-> &s_axis_ant_tready_o);

  // Nothing is accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |->
      s_axis_ant_tready_o == '0 && !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o &&
      !m_axis_tvalid_o && !s_axil_bvalid_o && !s_axil_rvalid_o && !irq_o);

  // The other outputs come from flops, so they still hold their reset values
  // in the first cycle after reset
  a_release_quiet :
  assert property (@(posedge clk_i) rst_ni && !$past(rst_ni) |->
      !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o && !m_axis_tvalid_o &&
      !s_axil_bvalid_o && !s_axil_rvalid_o && !irq_o);

endmodule
