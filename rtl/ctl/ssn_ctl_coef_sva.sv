// Coefficient bank access rules, for ssn_ctl_chk
/* verilator lint_off UNUSEDSIGNAL */
module ssn_ctl_coef_sva
  import ssn_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        regs_coef_bank_i,
    input logic                        regs_coef_write_i,
    input logic                        regs_coef_commit_i,
    input logic                        coef_write_i,
    input logic                        coef_write_refused_i,
    input logic                        coef_commit_refused_i,
    input logic [BANKS-1:0][      7:0] bank_bound_i,
    input logic                        bank_bind_i,
    input logic                        bank_bind_bank_i,
    input logic [BANKS-1:0]            bank_valid_i,
    input logic [BANKS-1:0][SET_W-1:0] bank_set_i,
    input logic                        sync_ctl_bind_valid_i,
    input logic [SET_W-1:0]            sync_ctl_bind_set_i,
    input logic                        ctl_chest_coef_we_o,
    input logic                        ctl_chest_coef_bank_o,
    input logic                        bind_request_i,
    input logic                        bind_ok_i,
    input logic                        bind_ok_bank_i
);

  logic [BANKS-1:0] bound;
  logic bind_same;

  assign bound[0]  = (bank_bound_i[0] != '0);
  assign bound[1]  = (bank_bound_i[1] != '0);
  assign bind_same = bank_bind_i && bank_bind_bank_i == regs_coef_bank_i;

  write_unbound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coef_write_i |-> !bound[regs_coef_bank_i] && !bind_same)
  else $error("window write into bank %0d while bound", regs_coef_bank_i);

  write_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coef_write_refused_i == (regs_coef_write_i &&
                                            (bound[regs_coef_bank_i] || bind_same)))
  else $error("window write refusal disagrees with the binding of bank %0d", regs_coef_bank_i);

  // Last cycle's write and binding
  logic meet_q;
  logic meet_bank_q;
  logic meet_valid_q;
  logic bind_q;
  logic bind_bank_q;
  logic [SET_W-1:0] bind_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meet_q       <= 1'b0;
      meet_bank_q  <= 1'b0;
      meet_valid_q <= 1'b0;
      bind_q       <= 1'b0;
      bind_bank_q  <= 1'b0;
      bind_set_q   <= '0;
    end else begin
      meet_q       <= regs_coef_write_i && bind_same;
      meet_bank_q  <= regs_coef_bank_i;
      meet_valid_q <= bank_valid_i[regs_coef_bank_i];
      bind_q       <= bank_bind_i;
      bind_bank_q  <= bank_bind_bank_i;
      bind_set_q   <= sync_ctl_bind_set_i;
    end
  end

  write_keeps_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   meet_q |-> !ctl_chest_coef_we_o && bank_valid_i[meet_bank_q] == meet_valid_q)
  else $error("window write that met a binding changed its bank");

  commit_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coef_commit_refused_i == (regs_coef_commit_i && bound[regs_coef_bank_i]))
  else $error("commit refusal disagrees with the binding of bank %0d", regs_coef_bank_i);

  bound_bank_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bound[0] |=> bank_set_i[0] == $past(
      bank_set_i[0]
  ) && (!bank_valid_i[0] || $past(
      bank_valid_i[0]
  )))
  else $error("bank 0 changed while bound");

  bound_bank_kept_1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bound[1] |=> bank_set_i[1] == $past(
      bank_set_i[1]
  ) && (!bank_valid_i[1] || $past(
      bank_valid_i[1]
  )))
  else $error("bank 1 changed while bound");

  // The binding sees a commit of the same cycle: what it binds is valid
  // with the set afterwards
  bind_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bind_q |-> bank_valid_i[bind_bank_q] && bank_set_i[bind_bank_q] == bind_set_q)
  else $error("window bound a bank that does not hold its set after the commit");

  // Sync's request is answered from registers exactly BIND_LAT cycles later
  bind_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bind_ok_i |-> $past(
      bind_request_i, BIND_LAT
  ))
  else $error("bind answer without a request BIND_LAT cycles before");

  bind_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bank_bind_i |=> bind_ok_i && bind_ok_bank_i == $past(
      bank_bind_bank_i
  ))
  else $error("binding not answered in the next cycle");

endmodule
