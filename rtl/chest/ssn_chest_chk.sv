// Assertions on the channel estimator's links, banks and release
module ssn_chest_chk
  import ssn_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    pilot_chest_valid_i,
    input logic                    pilot_chest_ready_o,
    input ssn_pilot_t              pilot_chest_beat_i,
    input logic                    chest_eq_valid_o,
    input logic                    chest_eq_ready_i,
    input ssn_chest_t              chest_eq_beat_o,
    input logic                    chest_ctl_release_valid_o,
    input logic                    chest_ctl_release_bank_o,
    input logic                    ctl_chest_coef_we_i,
    input logic                    ctl_chest_coef_bank_i,
    input logic                    busy_i,
    input logic                    bound_i,
    input logic                    bank_i,
    input logic                    pass_end_i,
    input logic                    trl_end_i,
    input logic                    coef_read_i,
    input logic                    hist_write_i,
    input logic       [GRID_W-1:0] hist_write_addr_i,
    input logic                    hist_read_i,
    input logic       [GRID_W-1:0] hist_read_addr_i
);

  logic out_fire;
  logic trl_bound_q;
  logic trl_bank_q;
  logic in_burst_q;
  logic [SYM_W-1:0] sym_q;
  logic [PAIR_W-1:0] pair_q;

  assign out_fire = chest_eq_valid_o && chest_eq_ready_i;

  // Handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chest_eq_valid_o && !chest_eq_ready_i |=> chest_eq_valid_o && $stable(
      chest_eq_beat_o
  ))
  else $error("chest_eq beat changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pilot_chest_valid_i && !pilot_chest_ready_o |=> pilot_chest_valid_i
                   && $stable(
      pilot_chest_beat_i
  ))
  else $error("pilot_chest beat changed before it was taken");

  // Beat order: HDR, pairs 0 up per symbol with symbols in order, TRL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst_q <= 1'b0;
      sym_q <= '0;
      pair_q <= '0;
    end else if (out_fire) begin
      case (chest_eq_beat_o.kind)
        BEAT_HDR: begin
          in_burst_q <= 1'b1;
          sym_q <= '0;
          pair_q <= '0;
        end
        BEAT_DATA: begin
          pair_q <= chest_eq_beat_o.last ? '0 : pair_q + 1'b1;
          if (chest_eq_beat_o.last) sym_q <= sym_q + 1'b1;
        end
        BEAT_TRL: in_burst_q <= 1'b0;
        default:  ;
      endcase
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_fire && chest_eq_beat_o.kind == BEAT_HDR |-> !in_burst_q)
  else $error("header inside a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_fire && chest_eq_beat_o.kind != BEAT_HDR |-> in_burst_q)
  else $error("beat outside a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_fire && chest_eq_beat_o.kind == BEAT_DATA
                   |-> chest_eq_beat_o.pair == pair_q && chest_eq_beat_o.sym == sym_q)
  else $error("pair or symbol out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_fire && chest_eq_beat_o.kind == BEAT_TRL |-> pair_q == '0)
  else $error("trailer inside a pass");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_fire && chest_eq_beat_o.kind == BEAT_DATA && chest_eq_beat_o.last
                   |-> chest_eq_beat_o.pair == ((chest_eq_beat_o.burst.desc.nfft == NFFT_1024)
                                                ? PAIR_W'(NUSED_MAX / 2 - 1) : PAIR_W'(NUSED_MAX / 4 - 1)))
  else $error("pass ended at the wrong pair");

  // One pass per SYM beat taken, killed or not, so every ring slot is freed
  logic [SYM_W:0] syms_in_q;
  logic [SYM_W:0] passes_q;
  logic in_fire;

  assign in_fire = pilot_chest_valid_i && pilot_chest_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syms_in_q <= '0;
      passes_q  <= '0;
    end else begin
      if (in_fire && pilot_chest_beat_i.kind == BEAT_HDR) begin
        syms_in_q <= '0;
      end else if (in_fire && pilot_chest_beat_i.kind == BEAT_SYM) begin
        syms_in_q <= syms_in_q + 1'b1;
      end
      if (in_fire && pilot_chest_beat_i.kind == BEAT_HDR) begin
        passes_q <= '0;
      end else if (pass_end_i) begin
        passes_q <= passes_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_end_i |-> passes_q < syms_in_q)
  else $error("pass without a SYM beat");

  assert property (@(posedge clk_i) disable iff (!rst_ni) trl_end_i |-> passes_q == syms_in_q)
  else $error("trailer after %0d passes for %0d SYM beats", passes_q, syms_in_q);

  // Coefficients: read only from the bank the burst has bound, never written while bound
  assert property (@(posedge clk_i) disable iff (!rst_ni) coef_read_i |-> busy_i && bound_i)
  else $error("coefficient read without a bound bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctl_chest_coef_we_i && busy_i && bound_i |-> ctl_chest_coef_bank_i != bank_i)
  else $error("coefficient write into the bound bank");

  // History: no read and write of one address in one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hist_write_i && hist_read_i |-> hist_write_addr_i != hist_read_addr_i)
  else $error("history read and write of one address");

  // Release exactly once per bound burst, in the cycle after its trailer left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trl_bound_q <= 1'b0;
      trl_bank_q  <= 1'b0;
    end else begin
      trl_bound_q <= out_fire && chest_eq_beat_o.kind == BEAT_TRL && chest_eq_beat_o.burst.bound;
      trl_bank_q  <= chest_eq_beat_o.burst.bank;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) chest_ctl_release_valid_o == trl_bound_q)
  else $error("release without exactly one bound trailer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chest_ctl_release_valid_o |-> chest_ctl_release_bank_o == trl_bank_q)
  else $error("release of the wrong bank");

endmodule
