// Assertions on the pilot estimator's links and state
module ssn_pilot_chk
  import ssn_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   fft_pilot_valid_i,
    input logic                   fft_pilot_ready_o,
    input ssn_bin_t               fft_pilot_beat_i,
    input logic                   pilot_chest_valid_o,
    input logic                   pilot_chest_ready_i,
    input ssn_pilot_t             pilot_chest_beat_o,
    input logic                   sym_in_i,
    input logic                   sym_out_i,
    input logic                   hdr_in_i,
    input logic                   trl_in_i,
    input logic                   pre_pick_i,
    input logic       [ANT_W-1:0] pre_pick_ant_i,
    input logic                   ref_pick_i,
    input logic       [ANT_W-1:0] ref_pick_ant_i,
    input logic                   slice_valid_i,
    input logic                   slice_ready_i,
    input ssn_bin_t               slice_beat_i
);

  // Handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pilot_chest_valid_o && !pilot_chest_ready_i |=> pilot_chest_valid_o
                   && $stable(
      pilot_chest_beat_o
  ))
  else $error("pilot_chest beat changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fft_pilot_valid_i && !fft_pilot_ready_o |=> fft_pilot_valid_i
                   && $stable(
      fft_pilot_beat_i
  ))
  else $error("fft_pilot beat changed before it was taken");

  // Beat order on the output: HDR, then per symbol its estimates and one SYM, then TRL
  logic in_burst_q;
  logic [SYM_W-1:0] next_sym_q;
  logic [CARRIER_W-1:0] last_carrier_q[NANT_MAX];
  logic out_fire;
  logic in_fire;

  assign out_fire = pilot_chest_valid_o && pilot_chest_ready_i;
  assign in_fire  = fft_pilot_valid_i && fft_pilot_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst_q <= 1'b0;
      next_sym_q <= '0;
    end else if (out_fire) begin
      case (pilot_chest_beat_o.kind)
        BEAT_HDR: begin
          in_burst_q <= 1'b1;
          next_sym_q <= '0;
        end
        BEAT_SYM: next_sym_q <= next_sym_q + 1'b1;
        BEAT_TRL: in_burst_q <= 1'b0;
        default:  ;
      endcase
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_fire && pilot_chest_beat_o.kind == BEAT_HDR |-> !in_burst_q)
  else $error("header inside a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_fire && pilot_chest_beat_o.kind != BEAT_HDR |-> in_burst_q)
  else $error("beat outside a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_fire && (pilot_chest_beat_o.kind == BEAT_DATA
                                || pilot_chest_beat_o.kind == BEAT_SYM)
                   |-> pilot_chest_beat_o.sym == next_sym_q)
  else $error("symbol out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_fire && pilot_chest_beat_o.kind == BEAT_DATA
                   |-> pilot_chest_beat_o.grid[1:0] == pilot_chest_beat_o.sym[1:0])
  else $error("estimate on a grid point without a pilot in this symbol");

  // Every data SYM beat from the FFT leaves as a SYM beat, killed or not,
  // because each one hands a ring slot downstream
  logic [SYM_W:0] syms_in_q;
  logic [SYM_W:0] syms_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syms_in_q  <= '0;
      syms_out_q <= '0;
    end else if (hdr_in_i) begin
      syms_in_q  <= '0;
      syms_out_q <= '0;
    end else begin
      if (sym_in_i) syms_in_q <= syms_in_q + 1'b1;
      if (sym_out_i) syms_out_q <= syms_out_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) trl_in_i |-> syms_out_q == syms_in_q)
  else $error("trailer after %0d SYM beats out for %0d in", syms_out_q, syms_in_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) sym_out_i |-> syms_out_q < syms_in_q)
  else $error("SYM beat out without one in");

  // Input bins of one antenna arrive in ascending carrier order within a symbol
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < NANT_MAX; a++) last_carrier_q[a] <= '0;
    end else if (in_fire) begin
      if (fft_pilot_beat_i.kind == BEAT_DATA) begin
        last_carrier_q[fft_pilot_beat_i.ant] <= fft_pilot_beat_i.carrier;
      end else begin
        for (int a = 0; a < NANT_MAX; a++) last_carrier_q[a] <= '0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_fire && fft_pilot_beat_i.kind == BEAT_DATA && last_carrier_q[fft_pilot_beat_i.ant] != '0
                   |-> fft_pilot_beat_i.carrier > last_carrier_q[fft_pilot_beat_i.ant])
  else $error("bins of one antenna out of carrier order");

  // Per-antenna picks stay below NANT
  assert property (@(posedge clk_i) disable iff (!rst_ni) pre_pick_i |-> 32'(pre_pick_ant_i) < NANT)
  else $error("preamble reference of antenna %0d with %0d antennas", pre_pick_ant_i, NANT);

  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_pick_i |-> 32'(ref_pick_ant_i) < NANT)
  else $error("reference read of antenna %0d with %0d antennas", ref_pick_ant_i, NANT);

  // Input slice: a bin waits there unchanged until the estimator takes it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slice_valid_i && !slice_ready_i |=> slice_valid_i && $stable(
      slice_beat_i
  ))
  else $error("bin in the input slice changed before it was taken");

endmodule
