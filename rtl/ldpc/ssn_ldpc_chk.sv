// Checker for ssn_ldpc: stream handshakes, pool read order and frees, the
// scoreboard invariant on the APP memory, and the port state in reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module ssn_ldpc_chk
  import ssn_pkg::*;
#(
    parameter int unsigned LANES = 384,
    localparam int unsigned APP_ADDR_W = $clog2(BG_COLS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       deint_ldpc_valid_i,
    input logic       deint_ldpc_ready_o,
    input ssn_group_t deint_ldpc_beat_i,

    input logic                  ldpc_deint_rd_valid_o,
    input logic                  ldpc_deint_rd_ready_i,
    input logic [POOL_COL_W-1:0] ldpc_deint_rd_col_o,
    input logic                  ldpc_deint_free_valid_o,
    input logic [     COL_W-1:0] ldpc_deint_free_cols_o,

    input logic                  ldpc_out_valid_o,
    input logic                  ldpc_out_ready_i,
    input ssn_hard_t             ldpc_out_beat_o,
    input logic      [LANES-1:0] ldpc_out_bits_o,

    input logic [SEQ_N-1:0] ctl_kill_i,

    // APP memory ports and the decoding phase
    input logic                  decoding_i,
    input logic                  core_start_i,
    input logic                  app_re_i,
    input logic [APP_ADDR_W-1:0] app_raddr_i,
    input logic                  app_we_i,
    input logic [APP_ADDR_W-1:0] app_waddr_i,
    input logic                  wr1_valid_i,
    input logic [           3:0] wr1_pos_i,
    input logic [           3:0] wr1_stored_pos_i
);

  localparam logic [POOL_COL_W-1:0] POOL_LAST = POOL_COL_W'(POOL_COLS - 1);

  logic group_accept;
  logic group_drop;
  logic drop_q;
  logic [COL_W-1:0] drop_cols_q;
  logic read_accept;
  logic [POOL_COL_W-1:0] read_next_q;
  logic [COL_W-1:0] read_left_q;
  logic [POOL_COL_W:0] claimed_q;
  logic [POOL_COL_W:0] unfreed_reads_q;
  logic [BG_COLS-1:0] pending_q;
  logic load_q;
  logic [SEQ_W-1:0] load_seq_q;
  logic load_kill;

  // Streams hold their beat until it moves
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ldpc_out_valid_o && !ldpc_out_ready_i |=>
      ldpc_out_valid_o && $stable(
      ldpc_out_beat_o
  ) && $stable(
      ldpc_out_bits_o
  ))
  else $error("ldpc_out beat changed or dropped before it moved");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ldpc_deint_rd_valid_o && !ldpc_deint_rd_ready_i |=>
      ldpc_deint_rd_valid_o && $stable(
      ldpc_deint_rd_col_o
  ))
  else $error("pool read request changed or dropped before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      deint_ldpc_valid_i && !deint_ldpc_ready_o |=>
      deint_ldpc_valid_i && $stable(
      deint_ldpc_beat_i
  ))
  else $error("group beat changed or dropped before it moved");

  // Nothing is offered or taken in reset
  assert property (@(posedge clk_i) !rst_ni |-> !deint_ldpc_ready_o && !ldpc_out_valid_o &&
      !ldpc_deint_rd_valid_o && !ldpc_deint_free_valid_o)
  else $error("port active in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ldpc_out_valid_o |-> !$isunknown(
      ldpc_out_beat_o.kind
  ))
  else $error("unknown beat kind");

  // Pool reads walk the group's columns in ring order; every column is freed
  // once, after its data has been read, and all of a group's columns are
  // freed before the next group is taken. The columns of a group become the
  // decoder's when its beat is taken, so a dropped group is freed in the
  // next cycle and no free falls in the cycle of a take.
  assign group_accept = deint_ldpc_valid_i && deint_ldpc_ready_o &&
      (deint_ldpc_beat_i.kind == BEAT_DATA);
  assign group_drop = group_accept && (ctl_kill_i[deint_ldpc_beat_i.burst.seq] ||
      (deint_ldpc_beat_i.group_cw == '0));
  assign read_accept = ldpc_deint_rd_valid_o && ldpc_deint_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_next_q <= '0;
      read_left_q <= '0;
      claimed_q <= '0;
      unfreed_reads_q <= '0;
      drop_q <= 1'b0;
      drop_cols_q <= '0;
    end else begin
      drop_q <= group_drop;
      if (group_drop) begin
        drop_cols_q <= deint_ldpc_beat_i.stored_cols;
      end
      if (group_accept && !group_drop) begin
        read_next_q <= deint_ldpc_beat_i.first_col;
        read_left_q <= deint_ldpc_beat_i.stored_cols;
      end else if (read_accept) begin
        read_next_q <= (read_next_q == POOL_LAST) ? '0 : read_next_q + 1'b1;
        read_left_q <= read_left_q - 1'b1;
      end
      claimed_q <= claimed_q + (group_accept ? (POOL_COL_W + 1)'(deint_ldpc_beat_i.stored_cols) : '0)
          - (ldpc_deint_free_valid_o ? (POOL_COL_W + 1)'(ldpc_deint_free_cols_o) : '0);
      unfreed_reads_q <= unfreed_reads_q + (POOL_COL_W + 1)'(read_accept) -
          (POOL_COL_W + 1)'(ldpc_deint_free_valid_o && !drop_q);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_accept |-> (read_left_q != '0) && (ldpc_deint_rd_col_o == read_next_q))
  else $error("pool read out of ring order or past the group");

  assert property (@(posedge clk_i) disable iff (!rst_ni) group_accept |-> claimed_q == '0)
  else $error("group taken while pool columns of the last one are still held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ldpc_deint_free_valid_o && !drop_q |->
      (ldpc_deint_free_cols_o == COL_W'(1'b1)) && (unfreed_reads_q != '0))
  else $error("pool column freed before it was read");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_q |-> ldpc_deint_free_valid_o && (ldpc_deint_free_cols_o == drop_cols_q))
  else $error("dropped group not freed in the cycle after it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) group_accept |-> !ldpc_deint_free_valid_o)
  else $error("pool columns freed in the cycle a group is taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ldpc_deint_free_valid_o |-> (POOL_COL_W + 1)'(ldpc_deint_free_cols_o) <= claimed_q)
  else $error("more pool columns freed than claimed");

  // Kill bit of the group under load, from the cycle after its take to the
  // load's end. Once set it stays set until the load ends, because the
  // controller holds it until the burst's trailer, which is taken after
  // every load of the burst. The soft buffer relies on this when it records
  // a kill seen during a load, and the proof of mutant 38 assumes it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
      load_seq_q <= '0;
    end else if (group_accept && !group_drop) begin
      load_q <= 1'b1;
      load_seq_q <= deint_ldpc_beat_i.burst.seq;
    end else if (core_start_i) begin
      load_q <= 1'b0;
    end
  end

  assign load_kill = ctl_kill_i[load_seq_q];

  assert property (@(posedge clk_i) disable iff (!rst_ni) group_accept |-> !load_q)
  else $error("group taken during a load");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_q && load_kill && !core_start_i |=> load_kill)
  else $error("kill bit of burst %0d cleared during the load of its group", load_seq_q);

  // APP memory: never a read and a write of one column in one cycle, and
  // never a decode read of a column whose write is still in the pipeline
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_re_i && app_we_i |-> app_raddr_i != app_waddr_i)
  else $error("APP read and write of one column in one cycle");

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (core_start_i) begin
      pending_q <= '0;
    end else if (decoding_i) begin
      for (int unsigned c = 0; c < BG_COLS; c++) begin
        if (app_re_i && (app_raddr_i == APP_ADDR_W'(c))) begin
          pending_q[c] <= 1'b1;
        end else if (app_we_i && (app_waddr_i == APP_ADDR_W'(c))) begin
          pending_q[c] <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decoding_i && app_re_i |-> !pending_q[app_raddr_i])
  else $error("decode read of a column with a write in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decoding_i && app_we_i |-> pending_q[app_waddr_i])
  else $error("decode write of a column that was not read");

  // The write side counts each edge's position instead of reading it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr1_valid_i |-> wr1_pos_i == wr1_stored_pos_i)
  else $error("write side position %0d, stored %0d", wr1_pos_i, wr1_stored_pos_i);

  // Output beats
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ldpc_out_valid_o && (ldpc_out_beat_o.kind == BEAT_DATA) |->
      ldpc_out_beat_o.col < ldpc_out_beat_o.burst.desc.kb)
  else $error("output column past kb");

endmodule
