// Assertions on the ssn_ingress ports, links and feeder invariants
module ssn_ingress_chk
  import ssn_pkg::*;
#(
    parameter  int unsigned NANT  = 2,
    localparam int unsigned NPIPE = (NANT + 1) / 2
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic       [  NANT-1:0]             s_axis_ant_tready_o,
    input logic                                sync_ingress_valid_i,
    input logic                                sync_ingress_ready_o,
    input ssn_burst_t                          sync_ingress_burst_i,
    input logic       [ NPIPE-1:0]             ingress_fft_valid_o,
    input logic       [ NPIPE-1:0]             ingress_fft_ready_i,
    input ssn_feed_t  [ NPIPE-1:0]             ingress_fft_beat_o,
    input logic       [TIME_W-1:0]             hist_written_q,
    input logic       [ NPIPE-1:0]             feeder_rd_valid,
    input logic       [ NPIPE-1:0][TIME_W-1:0] feeder_rd_time,
    input logic                                burst_valid,
    input logic       [ NPIPE-1:0]             feeder_ready,
    input ssn_burst_t                          burst,
    input logic                                burst_take,
    input logic       [ NPIPE-1:0]             feeder_overrun,
    input logic       [ NPIPE-1:0][ SEQ_W-1:0] feeder_overrun_seq,
    input logic                                ingress_ctl_overrun_o,
    input logic       [  SEQ_W-1:0]            ingress_ctl_overrun_seq_o
);

  // Ports take samples in every cycle outside reset
  a_tready :
  assert property (@(posedge clk_i) s_axis_ant_tready_o == {NANT{rst_ni}});

  a_sync_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_ingress_valid_i && !sync_ingress_ready_o |=>
      sync_ingress_valid_i && $stable(
      sync_ingress_burst_i
  ));

  // Decision slice in front of the feeders: a decision waits there, unchanged,
  // until every feeder is idle, and is then taken by all of them at once
  a_burst_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid && !(&feeder_ready) |=> burst_valid && $stable(
      burst
  ));
  a_burst_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_take |-> burst_valid && (&feeder_ready));

  for (genvar p = 0; p < NPIPE; p++) begin : g_pipe
    logic in_burst_q;
    logic moved;
    assign moved = ingress_fft_valid_o[p] && ingress_fft_ready_i[p];

    a_feed_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ingress_fft_valid_o[p] && !ingress_fft_ready_i[p] |=>
        ingress_fft_valid_o[p] && $stable(
        ingress_fft_beat_o[p]
    ));

    // The feeder reads only samples that are already in the history
    a_not_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni) feeder_rd_valid[p] |-> $signed(
        hist_written_q - feeder_rd_time[p]
    ) > 0);

    // HDR, data, TRL
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_burst_q <= 1'b0;
      end else if (moved) begin
        in_burst_q <= (ingress_fft_beat_o[p].kind != BEAT_TRL);
      end
    end

    a_hdr_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        moved && !in_burst_q |-> ingress_fft_beat_o[p].kind == BEAT_HDR);
    a_no_hdr_inside :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        moved && in_burst_q |-> ingress_fft_beat_o[p].kind inside {BEAT_DATA, BEAT_TRL});
  end

  // An overrun names the burst that the feeders took last
  logic [SEQ_W-1:0] taken_seq_q;
  always_ff @(posedge clk_i) begin
    if (burst_take) taken_seq_q <= burst.seq;
  end

  for (genvar p = 0; p < NPIPE; p++) begin : g_overrun
    a_overrun_seq :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        feeder_overrun[p] |-> feeder_overrun_seq[p] == taken_seq_q);
  end
  a_overrun_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ingress_ctl_overrun_o |-> ingress_ctl_overrun_seq_o == $past(taken_seq_q));

endmodule
