// Sample ports, DC removal, timestamps and the per-antenna history RAMs.
// Every sample set is stamped, written to the history and sent to sync. One
// feeder per FFT pipeline replays bursts from the history, derotated, at up to
// one beat per cycle. The ports are never stalled. Inputs from other units
// are registered on entry.
module ssn_ingress
  import ssn_pkg::*;
#(
    parameter  int unsigned NANT  = 2,
    localparam int unsigned NPIPE = (NANT + 1) / 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [NANT-1:0]       s_axis_ant_tvalid_i,
    output logic [NANT-1:0]       s_axis_ant_tready_o,
    input  logic [NANT-1:0][31:0] s_axis_ant_tdata_i,
    input  logic [NANT-1:0]       s_axis_ant_tuser_i,

    output logic                 ingress_sync_valid_o,
    output ssn_iq_t   [NANT-1:0] ingress_sync_sample_o,
    output ssn_time_t            ingress_sync_time_o,

    output ssn_time_t             ingress_ctl_time_o,
    output logic                  ingress_ctl_sample_o,
    output logic                  ingress_ctl_overrun_o,
    output logic      [SEQ_W-1:0] ingress_ctl_overrun_seq_o,
    output logic                  ingress_ctl_skew_o,
    output logic                  ingress_ctl_slot_fault_o,

    input  logic       sync_ingress_valid_i,
    output logic       sync_ingress_ready_o,
    input  ssn_burst_t sync_ingress_burst_i,

    output logic      [NPIPE-1:0] ingress_fft_valid_o,
    input  logic      [NPIPE-1:0] ingress_fft_ready_i,
    output ssn_feed_t [NPIPE-1:0] ingress_fft_beat_o,

    input ssn_cfg_t             ctl_cfg_i,
    input logic     [SEQ_N-1:0] ctl_kill_i
);

  localparam int unsigned DC_FRAC = 12;
  localparam int unsigned DC_W = IQ_W + DC_FRAC;

  // Settings that ingress does not use
  logic cfg_unused;
  assign cfg_unused = ^{ctl_cfg_i.backoff, ctl_cfg_i.detect_threshold, ctl_cfg_i.detect_min_power,
                        ctl_cfg_i.timeout};

  // Settings and kill bits, registered on entry
  logic [SLOT_SAMPLE_W-1:0] slot_len_q;
  logic [SLOT_W-1:0] slot_next_q;
  logic slot_next_write_q;
  logic [SEQ_N-1:0] kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_len_q <= '0;
      slot_next_q <= '0;
      slot_next_write_q <= 1'b0;
      kill_q <= '0;
    end else begin
      slot_len_q <= ctl_cfg_i.slot_len;
      slot_next_q <= ctl_cfg_i.slot_next;
      slot_next_write_q <= ctl_cfg_i.slot_next_write;
      kill_q <= ctl_kill_i;
    end
  end

  // Port stage
  logic port_valid_q;
  logic port_mark_q;
  logic port_skew_q;
  ssn_iq_t [NANT-1:0] port_sample_q;
  logic [NANT-1:0] port_beat;

  // Ready follows reset directly so that a sample in the first cycle after
  // reset is taken; a flop would hold it low for one more cycle.
  assign s_axis_ant_tready_o = {NANT{rst_ni}};
  assign port_beat = s_axis_ant_tvalid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      port_mark_q  <= 1'b0;
      port_skew_q  <= 1'b0;
    end else begin
      port_valid_q <= |port_beat;
      port_mark_q  <= |(port_beat & s_axis_ant_tuser_i);
      port_skew_q  <= (|port_beat) && !(&port_beat);
    end
  end

  for (genvar a = 0; a < NANT; a++) begin : g_port
    always_ff @(posedge clk_i) begin
      if (|port_beat) begin
        port_sample_q[a] <= port_beat[a] ? ssn_iq_t'(s_axis_ant_tdata_i[a]) : '0;
      end
    end
  end

  // Slot position
  logic [TIME_W-1:0] time_count_q;
  logic [SLOT_W-1:0] time_slot_q;
  logic [SLOT_SAMPLE_W-1:0] time_sample_q;
  logic time_started_q;
  logic time_aligned_q;
  logic next_pending_q;
  logic [SLOT_W-1:0] next_slot_reg_q;
  logic [SLOT_SAMPLE_W-1:0] position;
  logic slot_start;
  logic slot_fault;
  logic [SLOT_W-1:0] slot_number;

  assign position = time_sample_q + 1'b1;
  always_comb begin
    slot_start = 1'b0;
    slot_fault = 1'b0;
    if (!time_started_q) begin
      slot_start = port_mark_q;
    end else if (port_mark_q) begin
      slot_start = 1'b1;
      slot_fault = time_aligned_q && (position < slot_len_q);
    end else if (position >= slot_len_q) begin
      slot_start = 1'b1;
      slot_fault = 1'b1;
    end
    // Only a mark takes SLOT_NEXT. A slot started for a missing mark counts on
    // from the previous one, and a written number waits for the next mark.
    slot_number = (port_mark_q && next_pending_q) ? next_slot_reg_q : time_slot_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_count_q <= '0;
      time_slot_q <= '0;
      time_sample_q <= '0;
      time_started_q <= 1'b0;
      time_aligned_q <= 1'b0;
      next_pending_q <= 1'b1;
      next_slot_reg_q <= '0;
    end else begin
      if (port_valid_q) begin
        time_count_q   <= time_count_q + 1'b1;
        time_started_q <= 1'b1;
        if (port_mark_q) begin
          time_aligned_q <= 1'b1;
        end
        if (slot_start) begin
          time_slot_q   <= slot_number;
          time_sample_q <= '0;
        end else if (time_started_q) begin
          time_sample_q <= position;
        end
      end
      if (slot_next_write_q) begin
        next_pending_q  <= 1'b1;
        next_slot_reg_q <= slot_next_q;
      end else if (port_valid_q && port_mark_q) begin
        next_pending_q <= 1'b0;
      end
    end
  end

  // DC removal
  logic signed [NANT-1:0][DC_W-1:0] dc_re_q;
  logic signed [NANT-1:0][DC_W-1:0] dc_im_q;
  ssn_iq_t [NANT-1:0] dc_out;

  // The update takes two cycles, the step and then the sum, and the rounded
  // offset is refreshed in the cycle after that. Sample sets are at least 18
  // cycles apart, so all three are done long before the next set arrives.
  logic signed [NANT-1:0][IQ_W+1:0] dc_round_re_q;
  logic signed [NANT-1:0][IQ_W+1:0] dc_round_im_q;

  function automatic logic signed [IQ_W+1:0] dc_round(logic signed [DC_W-1:0] dc);
    return (IQ_W + 2)'((dc + DC_W'(1 << (DC_FRAC - 1))) >>> DC_FRAC);
  endfunction

  function automatic logic signed [IQ_W-1:0] dc_sub(logic signed [IQ_W-1:0] x,
                                                    logic signed [IQ_W+1:0] rounded);
    logic signed [IQ_W+1:0] diff;
    diff = (IQ_W + 2)'(x) - rounded;
    if (diff > (IQ_W + 2)'(2 ** (IQ_W - 1) - 1)) return IQ_W'(2 ** (IQ_W - 1) - 1);
    if (diff < -(IQ_W + 2)'(2 ** (IQ_W - 1))) return IQ_W'(-(2 ** (IQ_W - 1)));
    return diff[IQ_W-1:0];
  endfunction

  function automatic logic signed [DC_W-1:0] dc_step(logic signed [IQ_W-1:0] x,
                                                     logic signed [DC_W-1:0] dc);
    return DC_W'(x) - (dc >>> DC_FRAC);
  endfunction

  always_comb begin
    for (int a = 0; a < NANT; a++) begin
      dc_out[a].i = dc_sub(port_sample_q[a].i, dc_round_re_q[a]);
      dc_out[a].q = dc_sub(port_sample_q[a].q, dc_round_im_q[a]);
    end
  end

  logic dc_step_valid_q;
  logic signed [NANT-1:0][DC_W-1:0] dc_step_re_q;
  logic signed [NANT-1:0][DC_W-1:0] dc_step_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_step_valid_q <= 1'b0;
      dc_step_re_q <= '0;
      dc_step_im_q <= '0;
      dc_re_q <= '0;
      dc_im_q <= '0;
      dc_round_re_q <= '0;
      dc_round_im_q <= '0;
    end else begin
      dc_step_valid_q <= port_valid_q;
      for (int a = 0; a < NANT; a++) begin
        if (port_valid_q) begin
          dc_step_re_q[a] <= dc_step(port_sample_q[a].i, dc_re_q[a]);
          dc_step_im_q[a] <= dc_step(port_sample_q[a].q, dc_im_q[a]);
        end
        if (dc_step_valid_q) begin
          dc_re_q[a] <= dc_re_q[a] + dc_step_re_q[a];
          dc_im_q[a] <= dc_im_q[a] + dc_step_im_q[a];
        end
        dc_round_re_q[a] <= dc_round(dc_re_q[a]);
        dc_round_im_q[a] <= dc_round(dc_im_q[a]);
      end
    end
  end

  // Stamped samples to sync, ctl and the history
  ssn_time_t stamp;
  logic sync_valid_q;
  ssn_iq_t [NANT-1:0] sync_sample_q;
  ssn_time_t sync_time_q;
  logic skew_q;
  logic slot_fault_q;

  assign stamp.count  = time_count_q;
  assign stamp.slot   = slot_start ? slot_number : time_slot_q;
  assign stamp.sample = slot_start ? '0 : (time_started_q ? position : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_valid_q <= 1'b0;
      sync_time_q <= '0;
      skew_q <= 1'b0;
      slot_fault_q <= 1'b0;
    end else begin
      sync_valid_q <= port_valid_q;
      skew_q <= port_valid_q && port_skew_q;
      slot_fault_q <= port_valid_q && slot_fault;
      if (port_valid_q) begin
        sync_time_q <= stamp;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_valid_q) begin
      sync_sample_q <= dc_out;
    end
  end

  assign ingress_sync_valid_o = sync_valid_q;
  assign ingress_sync_sample_o = sync_sample_q;
  assign ingress_sync_time_o = sync_time_q;
  assign ingress_ctl_sample_o = sync_valid_q;
  assign ingress_ctl_skew_o = skew_q;
  assign ingress_ctl_slot_fault_o = slot_fault_q;

  // TIME and SAMPLE_COUNT view: slot and sample of the newest set, count of
  // sets taken. The controller registers it on entry and must see a set
  // PORT_CTL_LAG cycles after its port cycle. Behind the port flops it
  // therefore passes PORT_CTL_LAG - 2 registers here, the first loaded beside
  // the stamp.
  localparam int unsigned CTL_VIEW_STAGES = PORT_CTL_LAG - 2;
  ssn_time_t [CTL_VIEW_STAGES-1:0] ctl_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_time_q <= '0;
    end else begin
      if (port_valid_q) begin
        ctl_time_q[0].slot   <= stamp.slot;
        ctl_time_q[0].sample <= stamp.sample;
        ctl_time_q[0].count  <= time_count_q + 1'b1;
      end
      for (int stage = 1; stage < CTL_VIEW_STAGES; stage++) begin
        ctl_time_q[stage] <= ctl_time_q[stage-1];
      end
    end
  end
  assign ingress_ctl_time_o = ctl_time_q[CTL_VIEW_STAGES-1];

  // History: the write count advances in the cycle the write happens, so a
  // feeder read in any later cycle sees the sample
  logic [TIME_W-1:0] hist_written_q;
  logic [NANT-1:0] hist_re;
  logic [NPIPE-1:0][HIST_ADDR_W-1:0] hist_raddr;
  ssn_iq_t [NANT-1:0] hist_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_written_q <= '0;
    end else if (sync_valid_q) begin
      hist_written_q <= sync_time_q.count + 1'b1;
    end
  end

  for (genvar a = 0; a < NANT; a++) begin : g_hist
    ssn_ram_1p #(
        .WIDTH(2 * IQ_W),
        .DEPTH(HIST_DEPTH)
    ) u_ram (
        .clk_i(clk_i),
        .en_i(sync_valid_q || hist_re[a]),
        .we_i(sync_valid_q),
        .addr_i(sync_valid_q ? sync_time_q.count[HIST_ADDR_W-1:0] : hist_raddr[a/2]),
        .wdata_i(sync_sample_q[a]),
        .rdata_o(hist_rdata[a])
    );
  end

  // Feeders. The read strobes and times are watched by the bound checker only.
  logic [NPIPE-1:0] feeder_ready;
  logic [NPIPE-1:0] feeder_overrun;
  logic [NPIPE-1:0][SEQ_W-1:0] feeder_overrun_seq;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NPIPE-1:0] feeder_rd_valid;
  logic [NPIPE-1:0][TIME_W-1:0] feeder_rd_time;
  /* verilator lint_on UNUSEDSIGNAL */
  logic burst_take;

  // Decisions from sync pass a register slice, so the feeders start from flops
  logic burst_valid;
  ssn_burst_t burst;

  ssn_pipe #(
      .WIDTH($bits(ssn_burst_t))
  ) u_burst (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(sync_ingress_valid_i),
      .in_ready_o(sync_ingress_ready_o),
      .in_data_i(sync_ingress_burst_i),
      .out_valid_o(burst_valid),
      .out_ready_i(&feeder_ready),
      .out_data_o(burst)
  );

  assign burst_take = burst_valid && (&feeder_ready);

  for (genvar p = 0; p < NPIPE; p++) begin : g_feeder
    localparam bit HAS_ODD = (2 * p + 1) < NANT;
    logic [1:0] pair_re;
    ssn_iq_t [1:0] pair_rdata;

    assign pair_rdata[0] = hist_rdata[2*p];
    if (HAS_ODD) begin : g_odd
      assign pair_rdata[1]  = hist_rdata[2*p+1];
      assign hist_re[2*p+1] = pair_re[1];
    end else begin : g_no_odd
      logic pair_re_unused;
      assign pair_rdata[1]  = '0;
      assign pair_re_unused = pair_re[1];
    end
    assign hist_re[2*p] = pair_re[0];

    ssn_ingress_feeder #(
        .PIPE(p),
        .HAS_ODD(HAS_ODD)
    ) u_feeder (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .burst_take_i(burst_take),
        .burst_i(burst),
        .burst_ready_o(feeder_ready[p]),
        .hist_busy_i(sync_valid_q),
        .hist_written_i(hist_written_q),
        .hist_re_o(pair_re),
        .hist_addr_o(hist_raddr[p]),
        .hist_rdata_i(pair_rdata),
        .rd_valid_o(feeder_rd_valid[p]),
        .rd_time_o(feeder_rd_time[p]),
        .overrun_o(feeder_overrun[p]),
        .overrun_seq_o(feeder_overrun_seq[p]),
        .kill_i(kill_q),
        .feed_valid_o(ingress_fft_valid_o[p]),
        .feed_ready_i(ingress_fft_ready_i[p]),
        .feed_beat_o(ingress_fft_beat_o[p])
    );
  end

  // Every feeder replays the same burst, so any one that overran names it
  logic overrun_q;
  logic [SEQ_W-1:0] overrun_seq_q;
  logic [SEQ_W-1:0] overrun_seq;

  always_comb begin
    overrun_seq = '0;
    for (int p = 0; p < NPIPE; p++) begin
      if (feeder_overrun[p]) overrun_seq = feeder_overrun_seq[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q <= 1'b0;
      overrun_seq_q <= '0;
    end else begin
      overrun_q <= |feeder_overrun;
      if (|feeder_overrun) begin
        overrun_seq_q <= overrun_seq;
      end
    end
  end
  assign ingress_ctl_overrun_o = overrun_q;
  assign ingress_ctl_overrun_seq_o = overrun_seq_q;

endmodule
