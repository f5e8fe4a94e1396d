// Event probe bound into ssn_top: sample cycles, LLRs into the deinterleaver,
// payload beats and AXI4-Lite write acceptances
module ssn_top_ctl_probe
  import ssn_pkg::*;
  import ssn_top_ctl_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic                   clk_i,
    input logic [NANT-1:0]        s_axis_ant_tvalid_i,
    input logic                   s_axil_awvalid_i,
    input logic                   s_axil_awready_o,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input logic                   s_axil_arvalid_i,
    input logic                   s_axil_arready_o,
    input logic                   demap_deint_valid,
    input logic                   demap_deint_ready,
    input ssn_llr_t               demap_deint_beat,
    input logic                   m_axis_tvalid_o,
    input logic                   m_axis_tready_i,
    input ssn_axis_user_t         m_axis_tuser_o
);

  longint cycle = 0;

  always @(posedge clk_i) begin
    cycle++;
    top_cycle = cycle;
    if (s_axis_ant_tvalid_i[0]) port_sample_cycle.push_back(cycle);

    if (demap_deint_valid && demap_deint_ready && demap_deint_beat.kind == BEAT_DATA &&
        demap_deint_beat.last) begin
      llr_cycle[int'(demap_deint_beat.burst.seq)] = cycle;
      llr_sym[int'(demap_deint_beat.burst.seq)] = int'(demap_deint_beat.sym);
    end

    if (m_axis_tvalid_o && m_axis_tready_i) begin
      if (!beat_cycle.exists(int'(m_axis_tuser_o[7:0]))) beat_cycle[int'(m_axis_tuser_o[7:0])] = cycle;
      last_beat_cycle[int'(m_axis_tuser_o[7:0])] = cycle;
    end

    if (s_axil_awvalid_i && s_axil_awready_o) begin
      write_cycle = cycle;
      write_addr = s_axil_awaddr_i;
    end
    if (s_axil_arvalid_i && s_axil_arready_o) read_cycle = cycle;
  end

endmodule
