// Convergence tracking per codeword slice. Each written edge reports its new
// and old hard decisions in check-row order; a layer's row parity is folded
// over its edges, and at the end of every iteration a slice whose writes
// changed no decision and left every row even is frozen with its count.
module ssn_ldpc_conv
  import ssn_pkg::*;
#(
    parameter  int unsigned LANES  = 384,
    localparam int unsigned SLICES = LANES / Z_MIN
) (
    input logic clk_i,
    input logic rst_ni,

    // Group start
    input logic               start_i,
    input lift_e              z_i,
    input logic  [ITER_W-1:0] iters_i,
    input logic  [SLICES-1:0] active_i,

    // Write stage 2 of every edge
    input logic             valid_i,
    input logic             first_i,
    input logic             last_i,
    input logic             iter_last_i,
    input logic [LANES-1:0] hard_new_i,
    input logic [LANES-1:0] hard_old_i,

    output logic [SLICES-1:0]             frozen_o,
    output logic                          all_frozen_o,
    output logic [SLICES-1:0]             converged_o,
    output logic [SLICES-1:0][ITER_W-1:0] iters_o,
    output logic                          busy_o
);

  logic [LANES-1:0] parity_q;
  logic [LANES-1:0] parity_next;
  logic [LANES-1:0] change;
  logic [SLICES-1:0] chunk_change_q;
  logic [SLICES-1:0] chunk_odd_q;
  logic stage3_valid_q;
  logic stage3_last_q;
  logic stage3_iter_last_q;
  logic [SLICES-1:0] chunk_fail;
  logic [SLICES-1:0] slice_fail;
  logic [SLICES-1:0] iter_fail_q;
  logic [SLICES-1:0] iter_fail_next;
  logic [SLICES-1:0] frozen_q;
  logic [SLICES-1:0] converged_q;
  logic [SLICES-1:0][ITER_W-1:0] iters_q;
  logic [ITER_W-1:0] iter_count_q;
  logic [ITER_W-1:0] iter_cap_q;
  lift_e z_q;
  logic decide;
  logic at_cap;

  // Stage 2: row parity and changed decisions, reduced per 48-lane chunk
  assign parity_next = first_i ? hard_new_i : (parity_q ^ hard_new_i);
  assign change = hard_new_i ^ hard_old_i;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      parity_q <= parity_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int unsigned c = 0; c < SLICES; c++) begin
        chunk_change_q[c] <= |change[c*Z_MIN+:Z_MIN];
        chunk_odd_q[c] <= last_i && (|parity_next[c*Z_MIN+:Z_MIN]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_valid_q <= 1'b0;
      stage3_last_q <= 1'b0;
      stage3_iter_last_q <= 1'b0;
    end else begin
      stage3_valid_q <= valid_i;
      stage3_last_q <= valid_i && last_i;
      stage3_iter_last_q <= valid_i && iter_last_i;
    end
  end

  // Stage 3: fold chunks into slices of Z lanes
  assign chunk_fail = chunk_change_q | chunk_odd_q;

  always_comb begin
    slice_fail = '0;
    for (int unsigned s = 0; s < SLICES; s++) begin
      for (int unsigned c = 0; c < SLICES; c++) begin
        unique case (z_q)
          LIFT_48:  if (c == s) slice_fail[s] = slice_fail[s] | chunk_fail[c];
          LIFT_96:  if (c / 2 == s) slice_fail[s] = slice_fail[s] | chunk_fail[c];
          LIFT_192: if (c / 4 == s) slice_fail[s] = slice_fail[s] | chunk_fail[c];
          LIFT_384: if (c / 8 == s) slice_fail[s] = slice_fail[s] | chunk_fail[c];
        endcase
      end
    end
  end

  assign iter_fail_next = iter_fail_q | (stage3_valid_q ? slice_fail : '0);
  assign decide = stage3_valid_q && stage3_last_q && stage3_iter_last_q;
  assign at_cap = (iter_count_q + 1'b1) == iter_cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_fail_q <= '0;
      frozen_q <= '1;
      converged_q <= '0;
      iters_q <= '0;
      iter_count_q <= '0;
      iter_cap_q <= '0;
      z_q <= LIFT_48;
    end else if (start_i) begin
      iter_fail_q <= '0;
      frozen_q <= ~active_i;
      converged_q <= '0;
      iters_q <= '0;
      iter_count_q <= '0;
      iter_cap_q <= iters_i;
      z_q <= z_i;
    end else if (decide) begin
      iter_fail_q  <= '0;
      iter_count_q <= iter_count_q + 1'b1;
      for (int unsigned s = 0; s < SLICES; s++) begin
        if (!frozen_q[s] && (!iter_fail_next[s] || at_cap)) begin
          frozen_q[s] <= 1'b1;
          converged_q[s] <= !iter_fail_next[s];
          iters_q[s] <= iter_count_q + 1'b1;
        end
      end
    end else if (stage3_valid_q) begin
      iter_fail_q <= iter_fail_next;
    end
  end

  assign frozen_o = frozen_q;
  assign all_frozen_o = &frozen_q;
  assign converged_o = converged_q;
  assign iters_o = iters_q;
  assign busy_o = stage3_valid_q;

endmodule
