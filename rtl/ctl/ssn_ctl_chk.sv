// Checker for ssn_ctl: AXI4-Lite handshakes, queue counts and order, the
// credit rule, the descriptor stream, coefficient banks, kill and drop bits
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module ssn_ctl_chk
  import ssn_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 16
) (
    input logic clk_i,
    input logic rst_ni,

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
    input logic                   irq_o,

    input logic                   ctl_sync_valid_o,
    input logic                   ctl_sync_ready_i,
    input ssn_burst_t             ctl_sync_burst_o,
    input logic                   sync_ctl_sched_valid_i,
    input logic       [SEQ_W-1:0] sync_ctl_sched_seq_i,
    input logic                   chest_ctl_release_valid_i,
    input logic                   chest_ctl_release_bank_i,
    input logic                   ctl_chest_coef_we_o,
    input logic                   out_ctl_valid_i,
    input ssn_burst_t             out_ctl_burst_i,
    input logic       [SEQ_N-1:0] ctl_kill_o,
    input logic       [SEQ_N-1:0] ctl_drop_o,
    input logic                   ingress_ctl_overrun_i,
    input logic       [SEQ_W-1:0] ingress_ctl_overrun_seq_i,

    // Internal state
    input logic [SEQ_W-1:0]            next_seq_i,
    input logic [SEQ_W-1:0]            head_seq_i,
    input logic [SEQ_W-1:0]            done_seq_i,
    input logic [SEQ_W-1:0]            pop_seq_i,
    input logic                        post_accept_i,
    input logic [      7:0]            desc_count_i,
    input logic [      7:0]            cpl_count_i,
    input logic [      7:0]            sched_count_i,
    input logic [BANKS-1:0]            bank_valid_i,
    input logic [BANKS-1:0][SET_W-1:0] bank_set_i,
    input logic [BANKS-1:0][      7:0] bank_bound_i,
    input logic                        bank_bind_i,
    input logic                        bank_bind_bank_i,
    input logic                        stamp_i,
    input logic                        stamp_waited_i,
    input logic                        stamp_live_i,
    input logic [ TIME_W-1:0]          stamp_count_i,
    input logic [ TIME_W-1:0]          stamp_last_i
);

  logic [SEQ_W-1:0] queued;
  logic [SEQ_W-1:0] chain;
  logic [SEQ_W-1:0] waiting;
  logic [SEQ_W-1:0] outstanding;
  logic [SEQ_N-1:0] chain_mask;
  logic [SEQ_N-1:0] kill_q;
  logic [SEQ_N-1:0] drop_q;
  logic [SEQ_N-1:0] chain_mask_q;
  logic overrun_q;
  logic [SEQ_W-1:0] overrun_seq_q;
  logic trailer_q;
  logic [SEQ_W-1:0] trailer_seq_q;
  ssn_burst_t sync_burst_q;

  assign queued = next_seq_i - head_seq_i;
  assign chain = head_seq_i - done_seq_i;
  assign waiting = done_seq_i - pop_seq_i;
  assign outstanding = next_seq_i - pop_seq_i;

  always_comb begin
    for (int unsigned s = 0; s < SEQ_N; s++) begin
      chain_mask[s] = (SEQ_W'(s) - done_seq_i) < chain;
    end
  end

  // Nothing is accepted or offered in reset
  reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !s_axil_awready_o && !s_axil_wready_o &&
                   !s_axil_arready_o && !s_axil_bvalid_o && !s_axil_rvalid_o && !irq_o &&
                   !ctl_sync_valid_o)
  else $error("control port active in reset");

  // AXI4-Lite: manager side
  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i &&
                   $stable(
      s_axil_awaddr_i
  ))
  else $error("awvalid dropped or awaddr changed before awready");
  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i &&
                   $stable(
      s_axil_wdata_i
  ) && $stable(
      s_axil_wstrb_i
  ))
  else $error("wvalid dropped or write data changed before wready");
  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i &&
                   $stable(
      s_axil_araddr_i
  ))
  else $error("arvalid dropped or araddr changed before arready");

  // AXI4-Lite: subordinate side
  aw_w_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axil_awready_o == s_axil_wready_o)
  else $error("awready and wready differ");
  b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o &&
                   $stable(
      s_axil_bresp_o
  ))
  else $error("bvalid dropped or bresp changed before bready");
  r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o &&
                   $stable(
      s_axil_rdata_o
  ) && $stable(
      s_axil_rresp_o
  ))
  else $error("rvalid dropped or read data changed before rready");
  resp_codes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (s_axil_bvalid_o |-> s_axil_bresp_o inside {2'b00, 2'b10}) and
                   (s_axil_rvalid_o |-> s_axil_rresp_o inside {2'b00, 2'b10}))
  else $error("response other than OKAY or SLVERR");

  // Queue counts and the credit rule
  credit_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(outstanding) <= DESC_DEPTH && 32'(queued) <= DESC_DEPTH)
  else $error("%0d outstanding, %0d queued, above %0d", outstanding, queued, DESC_DEPTH);
  credit_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   post_accept_i |-> 32'(outstanding) < DESC_DEPTH)
  else $error("post accepted with %0d outstanding", outstanding);
  desc_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_count_i == queued)
  else $error("descriptor queue holds %0d, counters say %0d", desc_count_i, queued);
  cpl_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_count_i == waiting)
  else $error("completion queue holds %0d, counters say %0d", cpl_count_i, waiting);
  sync_valid_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_sync_valid_o == (queued != '0))
  else $error("descriptor offered with %0d queued", queued);

  // One trailer per burst in the chain, in order
  trailer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_ctl_valid_i |-> chain != '0 && out_ctl_burst_i.seq == done_seq_i)
  else
    $error(
        "trailer %0d, expected %0d with %0d in the chain", out_ctl_burst_i.seq, done_seq_i, chain
    );
  sched_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sync_ctl_sched_valid_i |-> chain_mask[sync_ctl_sched_seq_i] &&
                   32'(sched_count_i) < DESC_DEPTH)
  else $error("schedule for %0d, which is not in the chain or finds no room", sync_ctl_sched_seq_i);

  // Descriptor stream: only the abort mark may change while offered
  always_ff @(posedge clk_i) begin
    sync_burst_q <= ctl_sync_burst_o;
  end

  sync_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctl_sync_valid_o && !ctl_sync_ready_i |=> ctl_sync_valid_o &&
                   ctl_sync_burst_o.seq == sync_burst_q.seq &&
                   ctl_sync_burst_o.desc == sync_burst_q.desc &&
                   (ctl_sync_burst_o.flags.aborted || !sync_burst_q.flags.aborted))
  else $error("descriptor changed while offered");

  // Kill bits: only for bursts in the chain, cleared only by their trailer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q        <= '0;
      drop_q        <= '0;
      chain_mask_q  <= '0;
      overrun_q     <= 1'b0;
      overrun_seq_q <= '0;
      trailer_q     <= 1'b0;
      trailer_seq_q <= '0;
    end else begin
      kill_q        <= ctl_kill_o;
      drop_q        <= ctl_drop_o;
      chain_mask_q  <= chain_mask;
      overrun_q     <= ingress_ctl_overrun_i;
      overrun_seq_q <= ingress_ctl_overrun_seq_i;
      trailer_q     <= out_ctl_valid_i;
      trailer_seq_q <= out_ctl_burst_i.seq;
    end
  end

  kill_in_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ctl_kill_o & ~chain_mask) == '0)
  else $error("kill bit set outside the chain");
  kill_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trailer_q |-> !ctl_kill_o[trailer_seq_q])
  else $error("kill bit of %0d still set after its trailer", trailer_seq_q);
  kill_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (kill_q & ~ctl_kill_o) == '0 ||
                   (trailer_q && (kill_q & ~ctl_kill_o) == (SEQ_N'(1) << trailer_seq_q)))
  else $error("kill bit cleared without its trailer");

  // Drop bits: set by an overrun of a burst in the chain, held like kill bits
  logic [SEQ_N-1:0] drop_rise;
  logic [SEQ_N-1:0] overrun_bit_q;
  logic overrun_met_trailer_q;

  assign drop_rise = ctl_drop_o & ~drop_q;
  assign overrun_bit_q = overrun_q ? (SEQ_N'(1) << overrun_seq_q) : '0;
  assign overrun_met_trailer_q = trailer_q && trailer_seq_q == overrun_seq_q;

  drop_in_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ctl_drop_o & ~chain_mask) == '0)
  else $error("drop bit set outside the chain");
  drop_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trailer_q |-> !ctl_drop_o[trailer_seq_q])
  else $error("drop bit of %0d still set after its trailer", trailer_seq_q);
  drop_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (drop_q & ~ctl_drop_o) == '0 ||
                   (trailer_q && (drop_q & ~ctl_drop_o) == (SEQ_N'(1) << trailer_seq_q)))
  else $error("drop bit cleared without its trailer");
  drop_only_by_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (drop_rise & ~overrun_bit_q) == '0)
  else $error("drop bit set without an overrun of that burst");
  drop_on_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   overrun_q && chain_mask_q[overrun_seq_q] && !overrun_met_trailer_q |->
                   ctl_drop_o[overrun_seq_q])
  else $error("overrun of %0d in the chain left its drop bit clear", overrun_seq_q);

  // Coefficient banks
  one_valid_per_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(bank_valid_i[0] && bank_valid_i[1] && bank_set_i[0] == bank_set_i[1]))
  else $error("both banks valid with set %0d", bank_set_i[0]);
  release_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chest_ctl_release_valid_i |-> bank_bound_i[chest_ctl_release_bank_i] != '0 ||
                   (bank_bind_i && bank_bind_bank_i == chest_ctl_release_bank_i))
  else $error("release of bank %0d, which no burst has bound", chest_ctl_release_bank_i);
  bound_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(bank_bound_i[0]) <= DESC_DEPTH && 32'(bank_bound_i[1]) <= DESC_DEPTH)
  else $error("bank binding count above %0d", DESC_DEPTH);

  // Last-sample stamp. The count moves by at most one a cycle, so a burst
  // that waited at the head is stamped exactly when the count first exceeds
  // its last sample's index.
  stamp_on_arrival :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stamp_waited_i && stamp_live_i |->
                   stamp_i == (stamp_count_i == stamp_last_i + 1'b1))
  else $error("stamp %0d at count %0d for last sample %0d", stamp_i, stamp_count_i, stamp_last_i);

  logic unused_ok;
  assign unused_ok = ctl_chest_coef_we_o;

endmodule
