// Smallest rank among the valid candidates, as a balanced tree
module ssn_deint_pick #(
    parameter int unsigned N = 4,
    parameter int unsigned RANK_W = 8,
    localparam int unsigned INDEX_W = $clog2(N)
) (
    input  logic               valid_i[N],
    input  logic [ RANK_W-1:0] rank_i [N],
    output logic               valid_o,
    output logic [INDEX_W-1:0] index_o,
    output logic [ RANK_W-1:0] rank_o
);

  localparam int unsigned LEVELS = INDEX_W;

  logic               level_valid[LEVELS+1][N];
  logic [ RANK_W-1:0] level_rank [LEVELS+1][N];
  logic [INDEX_W-1:0] level_index[LEVELS+1][N];

  always_comb begin
    for (int i = 0; i < N; i++) begin
      level_valid[0][i] = valid_i[i];
      level_rank[0][i]  = rank_i[i];
      level_index[0][i] = INDEX_W'(i);
    end
    for (int level = 1; level <= LEVELS; level++) begin
      for (int i = 0; i < N; i++) begin
        level_valid[level][i] = 1'b0;
        level_rank[level][i]  = '0;
        level_index[level][i] = '0;
      end
      for (int i = 0; i < (N >> level); i++) begin
        logic take_right;
        take_right = level_valid[level-1][2*i+1] &&
            (!level_valid[level-1][2*i] || (level_rank[level-1][2*i+1] < level_rank[level-1][2*i]));
        level_valid[level][i] = level_valid[level-1][2*i] || level_valid[level-1][2*i+1];
        level_rank[level][i] = take_right ? level_rank[level-1][2*i+1] : level_rank[level-1][2*i];
        level_index[level][i] = take_right ? level_index[level-1][2*i+1] : level_index[level-1][2*i];
      end
    end
  end

  assign valid_o = level_valid[LEVELS][0];
  assign index_o = level_index[LEVELS][0];
  assign rank_o  = level_rank[LEVELS][0];

endmodule
