// Bound assertions for the equalizer
module ssn_eq_chk
  import ssn_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         chest_eq_valid_i,
    input logic                         chest_eq_ready_o,
    input ssn_chest_t                   chest_eq_beat_i,
    input logic                         eq_fft_ring_rd_en_o,
    input logic       [RING_SLOT_W-1:0] eq_fft_ring_rd_slot_o,
    input logic       [     PAIR_W-1:0] eq_fft_ring_rd_pair_o,
    input logic                         eq_fft_ring_free_valid_o,
    input logic       [RING_SLOT_W-1:0] eq_fft_ring_free_slot_o,
    input logic                         eq_demap_valid_o,
    input logic                         eq_demap_ready_i,
    input ssn_eqout_t                   eq_demap_beat_o,
    input logic                         skid_push,
    input logic                         skid_ready,
    input logic                         accept_context,
    input logic                         context_ready,
    input logic                         result_valid,
    input logic                         result_ready
);

  // Handshakes
  property p_hold(logic valid, logic ready, logic [$bits(
ssn_eqout_t
)-1:0] data);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_out_hold :
  assert property (p_hold(eq_demap_valid_o, eq_demap_ready_i, eq_demap_beat_o));

  a_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chest_eq_valid_i && !chest_eq_ready_o |=> chest_eq_valid_i && $stable(
      chest_eq_beat_i
  ));

  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !chest_eq_ready_o && !eq_demap_valid_o
      && !eq_fft_ring_rd_en_o && !eq_fft_ring_free_valid_o);

  // Internal queues never overflow
  a_skid_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_push |-> skid_ready);
  a_context_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_context |-> context_ready);
  a_result_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid |-> result_ready);

  // One set of registers holds the trailer's noise terms until the statistics
  // take them
  logic trl_accept;
  logic [ssn_eq_pkg::STAT_STAGE-1:0] trl_recent_q;

  assign trl_accept = chest_eq_valid_i && chest_eq_ready_o && (chest_eq_beat_i.kind == BEAT_TRL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trl_recent_q <= '0;
    end else begin
      trl_recent_q <= {trl_recent_q[ssn_eq_pkg::STAT_STAGE-2:0], trl_accept};
    end
  end

  a_noise_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trl_accept |-> (trl_recent_q == '0));

  // Output beat order: header, data, trailer
  logic out_in_burst_q;
  logic [SYM_W-1:0] out_sym_q;
  logic out_sym_open_q;
  logic out_fire;

  assign out_fire = eq_demap_valid_o && eq_demap_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_in_burst_q <= 1'b0;
      out_sym_q <= '0;
      out_sym_open_q <= 1'b0;
    end else if (out_fire) begin
      unique case (eq_demap_beat_o.kind)
        BEAT_HDR: begin
          out_in_burst_q <= 1'b1;
          out_sym_open_q <= 1'b0;
        end
        BEAT_TRL: out_in_burst_q <= 1'b0;
        default: begin
          out_sym_q <= eq_demap_beat_o.sym;
          out_sym_open_q <= !eq_demap_beat_o.last;
        end
      endcase
    end
  end

  a_out_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && eq_demap_beat_o.kind == BEAT_HDR |-> !out_in_burst_q);
  a_out_body :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && eq_demap_beat_o.kind != BEAT_HDR |-> out_in_burst_q);
  a_out_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire |-> eq_demap_beat_o.kind != BEAT_SYM);
  a_out_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && eq_demap_beat_o.kind == BEAT_DATA |-> eq_demap_beat_o.count inside {2'd1, 2'd2});
  a_out_symbol :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && eq_demap_beat_o.kind == BEAT_DATA && out_sym_open_q
      |-> eq_demap_beat_o.sym == out_sym_q);

  // Ring reads go pair by pair through a symbol and each slot is freed
  // exactly once after its last read
  logic [RING_SLOT_W-1:0] read_slot_q;
  logic [PAIR_W-1:0] read_next_q;
  logic [3:0] slot_busy_q;
  logic [3:0] slot_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= '0;
      read_next_q <= '0;
      slot_busy_q <= '0;
      slot_done_q <= '0;
    end else begin
      if (eq_fft_ring_rd_en_o) begin
        read_slot_q <= eq_fft_ring_rd_slot_o;
        read_next_q <= eq_fft_ring_rd_pair_o + 1'b1;
        slot_busy_q[eq_fft_ring_rd_slot_o] <= 1'b1;
      end
      if (chest_eq_valid_i && chest_eq_ready_o && chest_eq_beat_i.kind == BEAT_DATA
          && chest_eq_beat_i.last) begin
        slot_done_q[chest_eq_beat_i.sym[RING_SLOT_W-1:0]] <= 1'b1;
      end
      if (eq_fft_ring_free_valid_o) begin
        slot_busy_q[eq_fft_ring_free_slot_o] <= 1'b0;
        slot_done_q[eq_fft_ring_free_slot_o] <= 1'b0;
      end
    end
  end

  a_read_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eq_fft_ring_rd_en_o && eq_fft_ring_rd_pair_o == '0 |-> !slot_busy_q[eq_fft_ring_rd_slot_o]);
  a_read_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eq_fft_ring_rd_en_o && eq_fft_ring_rd_pair_o != '0
      |-> slot_busy_q[eq_fft_ring_rd_slot_o] && eq_fft_ring_rd_slot_o == read_slot_q
          && eq_fft_ring_rd_pair_o == read_next_q);
  a_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eq_fft_ring_free_valid_o |-> slot_busy_q[eq_fft_ring_free_slot_o]
          && slot_done_q[eq_fft_ring_free_slot_o]);
  a_free_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chest_eq_valid_i && chest_eq_ready_o && chest_eq_beat_i.kind == BEAT_DATA
      && chest_eq_beat_i.last |-> ##4 eq_fft_ring_free_valid_o
          && eq_fft_ring_free_slot_o == $past(
      chest_eq_beat_i.sym[RING_SLOT_W-1:0], 4
  ));

endmodule
