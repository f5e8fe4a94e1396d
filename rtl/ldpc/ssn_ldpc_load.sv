// Group loader. Copies a group's stored columns from the column pool into the
// APP memory and fills every other column the layers need with its constant
// (zero for punctured and unreached columns, the APP's largest positive value
// for filler). Each pool column is freed as soon as its data has arrived, and a
// dropped group is freed whole in the cycle after it is taken.
module ssn_ldpc_load
  import ssn_pkg::*;
  import ssn_ldpc_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned LLR_W = 6,
    localparam int unsigned APP_W = app_width(LLR_W),
    localparam int unsigned APP_ADDR_W = $clog2(BG_COLS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Group
    input  logic                  start_i,
    input  logic                  drop_i,
    input  logic [POOL_COL_W-1:0] first_col_i,
    input  logic [     COL_W-1:0] stored_cols_i,
    input  logic [      KB_W-1:0] kb_i,
    input  logic [   LAYER_W-1:0] layers_i,
    output logic                  done_o,

    // Pool read and free
    output logic                             rd_valid_o,
    input  logic                             rd_ready_i,
    output logic [POOL_COL_W-1:0]            rd_col_o,
    input  logic [     LANES-1:0][LLR_W-1:0] rd_data_i,
    output logic                             free_valid_o,
    output logic [     COL_W-1:0]            free_cols_o,

    // Arrived column, and the LLRs that go into the APP memory in its place
    output logic [LANES-1:0][LLR_W-1:0] arr_llr_o,
    input  logic [LANES-1:0][LLR_W-1:0] app_llr_i,

    // APP memory write
    output logic                   app_we_o,
    output logic [ APP_ADDR_W-1:0] app_waddr_o,
    output logic [LANES*APP_W-1:0] app_wdata_o
);

  localparam logic [POOL_COL_W-1:0] POOL_LAST = POOL_COL_W'(POOL_COLS - 1);
  localparam int unsigned SHIFT = dec_shift(LLR_W);
  // Filler bits are known zeros, so they start above anything that a check
  // message can take away and never change sign
  localparam logic [APP_W-1:0] FILLER = APP_W'(2 ** (APP_W - 1) - 1);

  logic busy_q;
  logic [POOL_COL_W-1:0] pool_col_q;
  logic [COL_W-1:0] issued_q;
  logic [COL_W-1:0] returned_q;
  logic [COL_W-1:0] stored_q;
  logic [COL_W-1:0] parity_end_q;
  logic [COL_W-1:0] app_col_q;
  logic [COL_W-1:0] fill_col_q;
  logic [COL_W-1:0] fill_end_q;
  logic [KB_W-1:0] kb_q;
  logic ret1_valid_q;
  logic ret2_valid_q;
  logic ret3_valid_q;
  logic rd_valid_q;
  logic free_valid_q;
  logic [COL_W-1:0] free_cols_q;
  logic [COL_W-1:0] ret1_col_q;
  logic [COL_W-1:0] ret2_col_q;
  logic [COL_W-1:0] ret3_col_q;
  logic [LANES-1:0][LLR_W-1:0] ret3_data_q;
  logic read_accept;
  logic fill_stored;
  logic fill_pending;
  logic fill_write;
  logic [APP_W-1:0] fill_value;
  logic [LANES-1:0][APP_W-1:0] pool_app;

  assign rd_valid_o = rd_valid_q;
  assign rd_col_o = pool_col_q;
  assign read_accept = rd_valid_o && rd_ready_i;

  // Constant columns, walked in order; stored columns are skipped
  assign fill_pending = busy_q && (fill_col_q != fill_end_q);
  assign fill_stored = ((fill_col_q >= COL_W'(BG_PUNCT_COLS)) && (fill_col_q < COL_W'(kb_q))) ||
      ((fill_col_q >= COL_W'(BG_SYS_COLS)) && (fill_col_q < parity_end_q));
  assign fill_write = fill_pending && !fill_stored && !ret3_valid_q;
  assign fill_value = ((fill_col_q >= COL_W'(kb_q)) && (fill_col_q < COL_W'(BG_SYS_COLS))) ?
      FILLER : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      pool_col_q <= '0;
      issued_q <= '0;
      returned_q <= '0;
      stored_q <= '0;
      parity_end_q <= '0;
      app_col_q <= '0;
      fill_col_q <= '0;
      fill_end_q <= '0;
      kb_q <= '0;
      ret1_valid_q <= 1'b0;
      ret2_valid_q <= 1'b0;
      ret3_valid_q <= 1'b0;
      rd_valid_q <= 1'b0;
      free_valid_q <= 1'b0;
      free_cols_q <= '0;
    end else begin
      ret1_valid_q <= read_accept;
      ret2_valid_q <= ret1_valid_q;
      ret3_valid_q <= ret2_valid_q;
      free_valid_q <= ret1_valid_q || (start_i && drop_i);
      if (ret1_valid_q) begin
        free_cols_q <= COL_W'(1);
      end else if (start_i && drop_i) begin
        free_cols_q <= stored_cols_i;
      end
      if (start_i && !drop_i) begin
        rd_valid_q <= (stored_cols_i != '0);
      end else if (read_accept) begin
        rd_valid_q <= (issued_q + 1'b1 != stored_q);
      end
      if (start_i && !drop_i) begin
        busy_q <= 1'b1;
        pool_col_q <= first_col_i;
        issued_q <= '0;
        returned_q <= '0;
        stored_q <= stored_cols_i;
        parity_end_q <= stored_cols_i + COL_W'(BG_SYS_COLS + BG_PUNCT_COLS) - COL_W'(kb_i);
        app_col_q <= COL_W'(BG_PUNCT_COLS);
        fill_col_q <= '0;
        fill_end_q <= COL_W'(BG_SYS_COLS) + layers_i;
        kb_q <= kb_i;
      end else begin
        if (read_accept) begin
          issued_q   <= issued_q + 1'b1;
          pool_col_q <= (pool_col_q == POOL_LAST) ? '0 : pool_col_q + 1'b1;
          app_col_q  <= (app_col_q == COL_W'(kb_q) - 1'b1) ? COL_W'(BG_SYS_COLS) : app_col_q + 1'b1;
        end
        if (ret3_valid_q) begin
          returned_q <= returned_q + 1'b1;
        end
        if (fill_pending && (fill_stored || !ret3_valid_q)) begin
          fill_col_q <= fill_col_q + 1'b1;
        end
        if (done_o) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_accept) begin
      ret1_col_q <= app_col_q;
    end
    if (ret1_valid_q) begin
      ret2_col_q <= ret1_col_q;
    end
    if (ret2_valid_q) begin
      ret3_col_q  <= ret2_col_q;
      ret3_data_q <= rd_data_i;
    end
  end

  // Pool data arrives two cycles after the accepted read and is registered
  // on entry, so the wide path to the APP memory starts from flops. The soft
  // buffer may replace it with the combined LLRs in the same cycle.
  assign arr_llr_o = ret3_data_q;

  always_comb begin
    for (int unsigned r = 0; r < LANES; r++) begin
      pool_app[r] = $unsigned(APP_W'($signed(app_llr_i[r]))) << SHIFT;
    end
  end

  assign app_we_o = ret3_valid_q || fill_write;
  assign app_waddr_o = ret3_valid_q ? ret3_col_q : fill_col_q;
  assign app_wdata_o = ret3_valid_q ? pool_app : {LANES{fill_value}};

  assign done_o = busy_q && (returned_q == stored_q) && !fill_pending && !ret1_valid_q &&
      !ret2_valid_q && !ret3_valid_q;

  // Frees: one column per arrival, or the whole group when it is dropped. The
  // columns become ours only when the group beat is taken, so the drop free
  // waits one cycle. It cannot meet an arrival, because that needs a load.
  assign free_valid_o = free_valid_q;
  assign free_cols_o = free_cols_q;

endmodule
