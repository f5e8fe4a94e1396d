// Column pool: LANES/48 single-port slice banks of 104 chunks each, a
// written flag per column and chunk, the side store and the decoder's read
// port. A chunk op takes the bank for one cycle (plain write) or two
// (read, then saturating add and write); the decoder's reads take every bank.
// The merged word is registered in a fourth stage before it is written, so
// the add and the wide fan-out to the banks' data pins take separate cycles.
module ssn_deint_pool
  import ssn_pkg::*;
  import ssn_deint_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned LLR_W = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // chunk ops
    input  logic                           op_valid_i,
    input  ssn_deint_op_t                  op_i,
    input  logic          [POOL_COL_W-1:0] op_col_i,
    input  logic          [    BANK_W-1:0] op_bank_i,
    input  logic          [     LLR_W-1:0] op_data_i [CHUNK_LANES],
    output logic                           op_ready_o,

    // claims clear the written flags
    input logic                  claim_valid_i,
    input logic [POOL_COL_W-1:0] claim_first_i,
    input logic [     COL_W-1:0] claim_count_i,

    // side store writes
    input logic              side_we_i,
    input logic [SIDE_W-1:0] side_waddr_i,
    input logic [ LLR_W-1:0] side_wdata_i[CHUNK_LANES],

    // decoder reads
    input  logic                             rd_valid_i,
    output logic                             rd_ready_o,
    input  logic [POOL_COL_W-1:0]            rd_col_i,
    output logic [     LANES-1:0][LLR_W-1:0] rd_data_o,

    output logic                  busy_o       [2],
    output logic                  write_valid_o,
    output logic [POOL_COL_W-1:0] write_col_o
);

  localparam int unsigned SLICE_BANKS = LANES / CHUNK_LANES;
  localparam int unsigned WORD_W = CHUNK_LANES * LLR_W;
  localparam logic signed [LLR_W:0] LLR_MAX = (LLR_W + 1)'((1 << (LLR_W - 1)) - 1);

  // Written flags
  logic [SLICE_BANKS-1:0] written_q       [  POOL_COLS];

  // Second stage of a chunk op
  logic                   s2_valid_q;
  logic [ POOL_COL_W-1:0] s2_col_q;
  logic [     BANK_W-1:0] s2_bank_q;
  logic [      LLR_W-1:0] s2_data_q       [CHUNK_LANES];
  logic [     LANE_W-1:0] s2_lo_q;
  logic [     LANE_W-1:0] s2_hi_q;
  logic                   s2_rmw_q;
  logic                   s2_merge_q;
  logic                   s2_tag_q;

  // Third stage: old chunk and side part registered, sum and write
  logic                   s3_valid_q;
  logic [ POOL_COL_W-1:0] s3_col_q;
  logic [     BANK_W-1:0] s3_bank_q;
  logic [      LLR_W-1:0] s3_data_q       [CHUNK_LANES];
  logic [     LANE_W-1:0] s3_lo_q;
  logic [     LANE_W-1:0] s3_hi_q;
  logic                   s3_rmw_q;
  logic                   s3_merge_q;
  logic                   s3_tag_q;
  logic [     WORD_W-1:0] s3_old_q;
  logic [     WORD_W-1:0] s3_side_q;
  logic [     WORD_W-1:0] s2_old_word;

  // Fourth stage: the word that is written
  logic                   s4_valid_q;
  logic [ POOL_COL_W-1:0] s4_col_q;
  logic [     BANK_W-1:0] s4_bank_q;
  logic                   s4_tag_q;
  logic [     WORD_W-1:0] s4_wdata_q;

  logic                   yield_q;
  logic                   unused_op_order;
  logic                   rd_ready_q;
  logic                   rd_grant;
  logic                   rd1_valid_q;
  logic [ POOL_COL_W-1:0] rd1_col_q;
  logic [SLICE_BANKS-1:0] rd1_written;

  logic [ POOL_COL_W-1:0] s1_col;
  logic [     BANK_W-1:0] s1_bank;
  logic                   s1_rmw;

  logic [     WORD_W-1:0] bank_rdata      [SLICE_BANKS];
  logic [     WORD_W-1:0] bank_wdata;
  logic [     WORD_W-1:0] side_rdata;
  logic [     WORD_W-1:0] side_wdata;

  // The rows give the pool column and bank with the op
  assign unused_op_order = ^{op_i.stamp, op_i.second, op_i.slot, op_i.col, op_i.chunk};

  // Op address and flag. The lookup is an OR over decoded matches, because
  // a chain of overriding ifs is built as a 208-deep priority chain.
  always_comb begin
    s1_col  = op_col_i;
    s1_bank = op_bank_i;
    s1_rmw  = 1'b0;
    for (int c = 0; c < POOL_COLS; c++) begin
      for (int b = 0; b < SLICE_BANKS; b++) begin
        s1_rmw = s1_rmw | ((s1_col == POOL_COL_W'(c)) && (s1_bank == BANK_W'(b)) && written_q[c][b]);
      end
    end
  end

  // A read-modify-write waits while a later stage holds a write to its bank;
  // every op waits while the decoder asks for a column
  assign op_ready_o = !yield_q && !(s1_rmw && ((s2_valid_q && (s2_bank_q == s1_bank)) ||
      (s3_valid_q && (s3_bank_q == s1_bank)) || (s4_valid_q && (s4_bank_q == s1_bank))));
  assign rd_ready_o = rd_ready_q;
  assign rd_grant = rd_valid_i && rd_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yield_q <= 1'b0;
      rd_ready_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      rd1_valid_q <= 1'b0;
    end else begin
      yield_q <= rd_valid_i;
      rd_ready_q <= rd_valid_i && !(op_valid_i && op_ready_o) && !s2_valid_q && !s3_valid_q;
      s2_valid_q <= op_valid_i && op_ready_o;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      rd1_valid_q <= rd_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_i && op_ready_o) begin
      s2_col_q   <= s1_col;
      s2_bank_q  <= s1_bank;
      s2_data_q  <= op_data_i;
      s2_lo_q    <= op_i.lo;
      s2_hi_q    <= op_i.hi;
      s2_rmw_q   <= s1_rmw;
      s2_merge_q <= op_i.merge;
      s2_tag_q   <= op_i.tag;
    end
    if (s2_valid_q) begin
      s3_col_q   <= s2_col_q;
      s3_bank_q  <= s2_bank_q;
      s3_data_q  <= s2_data_q;
      s3_lo_q    <= s2_lo_q;
      s3_hi_q    <= s2_hi_q;
      s3_rmw_q   <= s2_rmw_q;
      s3_merge_q <= s2_merge_q;
      s3_tag_q   <= s2_tag_q;
      s3_old_q   <= s2_old_word;
      s3_side_q  <= side_rdata;
    end
    if (s3_valid_q) begin
      s4_col_q   <= s3_col_q;
      s4_bank_q  <= s3_bank_q;
      s4_tag_q   <= s3_tag_q;
      s4_wdata_q <= bank_wdata;
    end
    if (rd_grant) begin
      rd1_col_q <= rd_col_i;
    end
  end

  // The decoder owns the columns it reads, so their flags hold still and are
  // looked up a cycle after the request, beside the bank read
  always_comb begin
    rd1_written = '0;
    for (int c = 0; c < POOL_COLS; c++) begin
      if (rd1_col_q == POOL_COL_W'(c)) begin
        rd1_written = written_q[c];
      end
    end
  end

  // Flags: set by the first op on a chunk, cleared when a group claims the column
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < POOL_COLS; c++) begin
        written_q[c] <= '0;
      end
    end else begin
      if (claim_valid_i) begin
        for (int c = 0; c < POOL_COLS; c++) begin
          logic [POOL_COL_W:0] offset;
          offset = (POOL_COL_W'(c) >= claim_first_i) ?
              (POOL_COL_W + 1)'(POOL_COL_W'(c) - claim_first_i) :
              (POOL_COL_W + 1)'(c + POOL_COLS) - (POOL_COL_W + 1)'(claim_first_i);
          if (offset < (POOL_COL_W + 1)'(claim_count_i)) begin
            written_q[c] <= '0;
          end
        end
      end
      if (op_valid_i && op_ready_o) begin
        for (int c = 0; c < POOL_COLS; c++) begin
          for (int b = 0; b < SLICE_BANKS; b++) begin
            if ((s1_col == POOL_COL_W'(c)) && (s1_bank == BANK_W'(b))) begin
              written_q[c][b] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    s2_old_word = '0;
    for (int b = 0; b < SLICE_BANKS; b++) begin
      if (s2_bank_q == BANK_W'(b)) begin
        s2_old_word = bank_rdata[b];
      end
    end
  end

  // Third stage data: merge the side part, add into the old chunk
  always_comb begin
    logic [WORD_W-1:0] old_word;
    old_word = s3_old_q;
    for (int l = 0; l < CHUNK_LANES; l++) begin
      logic [LLR_W-1:0] incoming;
      logic [LLR_W-1:0] old_value;
      logic signed [LLR_W:0] sum;
      logic in_mask;
      old_value = old_word[l*LLR_W+:LLR_W];
      incoming = (s3_merge_q && (LANE_W'(l) > s3_hi_q)) ? s3_side_q[l*LLR_W+:LLR_W] : s3_data_q[l];
      in_mask = (LANE_W'(l) >= s3_lo_q) && (s3_merge_q || (LANE_W'(l) <= s3_hi_q));
      sum = (LLR_W + 1)'($signed(old_value)) + (LLR_W + 1)'($signed(incoming));
      if (sum > LLR_MAX) begin
        sum = LLR_MAX;
      end else if (sum < -LLR_MAX) begin
        sum = -LLR_MAX;
      end
      if (in_mask) begin
        bank_wdata[l*LLR_W+:LLR_W] = s3_rmw_q ? LLR_W'(sum) : incoming;
      end else begin
        bank_wdata[l*LLR_W+:LLR_W] = s3_rmw_q ? old_value : '0;
      end
    end
  end

  // Slice banks. An op that waits still reads its old chunk, so the enable
  // does not wait on the ready, and the op reads it again when it is taken.
  // A write or a decoder read takes the bank ahead of it.
  for (genvar b = 0; b < SLICE_BANKS; b++) begin : g_bank
    logic                  bank_en;
    logic                  bank_we;
    logic [POOL_COL_W-1:0] bank_addr;
    logic                  bank_write;
    logic                  bank_read;

    assign bank_write = s4_valid_q && (s4_bank_q == BANK_W'(b));
    assign bank_read = op_valid_i && s1_rmw && (s1_bank == BANK_W'(b));
    assign bank_en = rd_grant || bank_write || bank_read;
    assign bank_we = !rd_grant && bank_write;
    assign bank_addr = rd_grant ? rd_col_i : (bank_write ? s4_col_q : s1_col);

    ssn_ram_1p #(
        .WIDTH(WORD_W),
        .DEPTH(POOL_COLS)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (bank_en),
        .we_i   (bank_we),
        .addr_i (bank_addr),
        .wdata_i(s4_wdata_q),
        .rdata_o(bank_rdata[b])
    );
  end

  // Side store. A merge op reads its side part whether or not it is taken,
  // so the read enable does not wait on the ready. A later read repeats it.
  always_comb begin
    for (int l = 0; l < CHUNK_LANES; l++) begin
      side_wdata[l*LLR_W+:LLR_W] = side_wdata_i[l];
    end
  end

  ssn_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(SIDE_ENTRIES)
  ) u_side (
      .clk_i  (clk_i),
      .re_i   (op_valid_i && op_i.merge),
      .raddr_i(op_i.side),
      .rdata_o(side_rdata),
      .we_i   (side_we_i),
      .waddr_i(side_waddr_i),
      .wdata_i(side_wdata)
  );

  // Read port: unwritten chunks read as zero
  always_ff @(posedge clk_i) begin
    if (rd1_valid_q) begin
      for (int b = 0; b < SLICE_BANKS; b++) begin
        for (int l = 0; l < CHUNK_LANES; l++) begin
          rd_data_o[b*CHUNK_LANES+l] <= rd1_written[b] ? bank_rdata[b][l*LLR_W+:LLR_W] : '0;
        end
      end
    end
  end

  assign busy_o[0] = (s2_valid_q && !s2_tag_q) || (s3_valid_q && !s3_tag_q) ||
      (s4_valid_q && !s4_tag_q);
  assign busy_o[1] = (s2_valid_q && s2_tag_q) || (s3_valid_q && s3_tag_q) ||
      (s4_valid_q && s4_tag_q);
  assign write_valid_o = s4_valid_q;
  assign write_col_o = s4_col_q;

endmodule
