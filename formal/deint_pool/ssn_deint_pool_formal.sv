// Proof harness: column pool ownership of the deinterleaver
module ssn_deint_pool_formal
  import ssn_pkg::*;
#(
    parameter int unsigned LANES = 96,
    parameter int unsigned LLR_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                demap_valid_i,
    input ssn_llr_t                                            demap_beat_i,
    input logic signed [           1:0][QM_MAX-1:0][LLR_W-1:0] demap_llr_i,
    input logic                                                ldpc_ready_i,
    input logic                                                rd_valid_i,
    input logic        [POOL_COL_W-1:0]                        rd_col_i,
    input logic                                                free_valid_i,
    input logic        [     COL_W-1:0]                        free_cols_i,
    input logic        [     SEQ_N-1:0]                        kill_i
);

  logic                              demap_ready;
  logic                              group_valid;
  ssn_group_t                        group;
  logic                              rd_ready;
  logic       [LANES-1:0][LLR_W-1:0] rd_data;

  ssn_deint #(
      .LANES(LANES),
      .LLR_W(LLR_W)
  ) u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .demap_deint_valid_i    (demap_valid_i),
      .demap_deint_ready_o    (demap_ready),
      .demap_deint_beat_i     (demap_beat_i),
      .demap_deint_llr_i      (demap_llr_i),
      .deint_ldpc_valid_o     (group_valid),
      .deint_ldpc_ready_i     (ldpc_ready_i),
      .deint_ldpc_beat_o      (group),
      .ldpc_deint_rd_valid_i  (rd_valid_i),
      .ldpc_deint_rd_ready_o  (rd_ready),
      .ldpc_deint_rd_col_i    (rd_col_i),
      .deint_ldpc_rd_data_o   (rd_data),
      .ldpc_deint_free_valid_i(free_valid_i),
      .ldpc_deint_free_cols_i (free_cols_i),
      .ctl_kill_i             (kill_i)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  function automatic logic [POOL_COLS-1:0] ring_mask(logic [POOL_COL_W-1:0] first,
                                                     logic [COL_W-1:0] count);
    logic [2*POOL_COLS-1:0] wide;
    wide = ((2 * POOL_COLS)'(1) << count) - 1'b1;
    wide = wide << first;
    return wide[POOL_COLS-1:0] | wide[2*POOL_COLS-1:POOL_COLS];
  endfunction

  // Owners: the deinterleaver from its claim, the decoder from the group's
  // DATA beat until it frees the columns at the tail
  logic [POOL_COLS-1:0] deint_owned_q;
  logic [POOL_COLS-1:0] ldpc_owned_q;
  logic [POOL_COL_W-1:0] tail_q;
  logic group_fire;
  logic [POOL_COLS-1:0] claim_mask;
  logic [POOL_COLS-1:0] group_mask;
  logic [POOL_COLS-1:0] free_mask;
  logic [POOL_COL_W:0] tail_sum;

  assign group_fire = group_valid && ldpc_ready_i && group.kind == BEAT_DATA;
  assign claim_mask = ring_mask(u_dut.head_q, u_dut.stored_q);
  assign group_mask = ring_mask(group.first_col, group.stored_cols);
  assign free_mask  = ring_mask(tail_q, free_cols_i);
  assign tail_sum   = (POOL_COL_W + 1)'(tail_q) + (POOL_COL_W + 1)'(free_cols_i);

  // Decoder: reads and frees only what it holds, oldest first
  always_comb begin
    if (rst_ni) begin
      if (rd_valid_i) assume (ldpc_owned_q[rd_col_i]);
      if (free_valid_i) assume (free_cols_i != '0 && (free_mask & ~ldpc_owned_q) == '0);
      assume (rd_col_i < POOL_COL_W'(POOL_COLS));
    end
  end

  // Demapper: one fixed legal format (Z = 48, kb = 6, E = 384, QPSK, one
  // codeword), beats in burst order
  always_comb begin
    if (rst_ni && demap_valid_i) begin
      assume (demap_beat_i.burst.desc.z == LIFT_48);
      assume (demap_beat_i.burst.desc.kb == 4'd6);
      assume (demap_beat_i.burst.desc.e == E_W'(384));
      assume (demap_beat_i.burst.desc.qam == QAM_4);
      assume (demap_beat_i.burst.desc.ncw == NCW_W'(1));
      assume (demap_beat_i.burst.desc.nsym == 8'd4);
      assume (demap_beat_i.count != 2'd0 || demap_beat_i.kind != BEAT_DATA);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deint_owned_q <= '0;
      ldpc_owned_q  <= '0;
      tail_q        <= '0;
    end else begin
      deint_owned_q <= (deint_owned_q | (u_dut.claim ? claim_mask : '0)) &
          ~(group_fire ? group_mask : '0);
      ldpc_owned_q <= (ldpc_owned_q | (group_fire ? group_mask : '0)) &
          ~(free_valid_i ? free_mask : '0);
      if (free_valid_i) begin
        tail_q <= (tail_sum >= (POOL_COL_W + 1)'(POOL_COLS)) ?
            POOL_COL_W'(tail_sum - POOL_COLS) : POOL_COL_W'(tail_sum);
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // a region is written only by its owner
      assert (!u_dut.pool_write_valid || (deint_owned_q[u_dut.pool_write_col] &&
                                          !ldpc_owned_q[u_dut.pool_write_col]));

      // claimed only while free, in ring order from the head
      assert (!u_dut.claim || (claim_mask & (deint_owned_q | ldpc_owned_q)) == '0);

      // handed over whole, exactly once
      assert (!group_fire || (group_mask & ~deint_owned_q) == '0);
      assert ((deint_owned_q & ldpc_owned_q) == '0);
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (u_dut.claim);
      cover (u_dut.pool_write_valid);
      cover (group_fire);
      cover (free_valid_i && ldpc_owned_q == '0);
    end
  end

  logic unused;
  assign unused = ^{demap_ready, rd_ready, rd_data};

endmodule
