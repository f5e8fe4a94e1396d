// Smallest rank among the valid candidates, the lower index on a tie. Every
// pair is compared at once and a candidate wins when it is ahead of every
// other valid one, so the depth is one compare and an AND, not a tree of
// compares and muxes. The winner comes as a one-hot word and as an index.
module ssn_deint_pick #(
    parameter int unsigned N = 4,
    parameter int unsigned RANK_W = 8,
    localparam int unsigned INDEX_W = $clog2(N)
) (
    input  logic               valid_i[N],
    input  logic [ RANK_W-1:0] rank_i [N],
    output logic               valid_o,
    output logic [      N-1:0] hot_o,
    output logic [INDEX_W-1:0] index_o,
    output logic [ RANK_W-1:0] rank_o
);

  // ahead[i][j], for i below j: candidate i goes before candidate j
  logic [N-1:0] ahead[N];

  always_comb begin
    for (int i = 0; i < N; i++) begin
      ahead[i] = '0;
      for (int j = i + 1; j < N; j++) begin
        ahead[i][j] = (rank_i[i] <= rank_i[j]);
      end
    end
  end

  // Winner
  always_comb begin
    for (int i = 0; i < N; i++) begin
      hot_o[i] = valid_i[i];
      for (int j = 0; j < N; j++) begin
        if (j < i) begin
          hot_o[i] = hot_o[i] && (!valid_i[j] || !ahead[j][i]);
        end else if (j > i) begin
          hot_o[i] = hot_o[i] && (!valid_i[j] || ahead[i][j]);
        end
      end
    end
  end

  always_comb begin
    valid_o = 1'b0;
    index_o = '0;
    rank_o  = '0;
    for (int i = 0; i < N; i++) begin
      valid_o = valid_o | valid_i[i];
      index_o = index_o | (hot_o[i] ? INDEX_W'(i) : '0);
      rank_o  = rank_o | (hot_o[i] ? rank_i[i] : '0);
    end
  end

endmodule
