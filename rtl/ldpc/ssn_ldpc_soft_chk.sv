// Checker for the soft buffer: bank ports, write-back order per entry,
// record updates, the clearing of store ranges and dropped groups
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module ssn_ldpc_soft_chk
  import ssn_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned SOFT_ENTRIES = 8,
    parameter int unsigned COLS = SOFT_COLS,
    localparam int unsigned PAIRS = COLS / 2,
    localparam int unsigned BANK_DEPTH = SOFT_ENTRIES * PAIRS,
    localparam int unsigned BANK_ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1,
    localparam int unsigned ENTRY_W = (SOFT_ENTRIES > 1) ? $clog2(SOFT_ENTRIES) : 1,
    localparam int unsigned RECORD_W = $bits(lift_e) + KB_W + 4 + SOFT_COL_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               hdr_valid_i,
    input soft_e              hdr_soft_i,
    input logic  [SBUF_W-1:0] hdr_sbuf_i,
    input logic  [ NCW_W-1:0] hdr_ncw_i,
    input lift_e              hdr_z_i,

    input logic                start_i,
    input soft_e               soft_i,
    input logic                drop_i,
    input logic  [ SBUF_W-1:0] sbuf_i,
    input lift_e               z_i,
    input logic  [  NCW_W-1:0] cw_base_i,
    input logic                load_end_i,
    input logic  [ENTRY_W-1:0] entry_i,

    // Columns owed a write-back, bank requests
    input logic                    claim_i,
    input logic [  SOFT_COL_W-1:0] claim_col_i,
    input logic [             1:0] bank_read_i,
    input logic [ BANK_ADDR_W-1:0] read_addr_i,
    input logic [             1:0] bank_write_i,
    input logic [ BANK_ADDR_W-1:0] write_addr_i,
    input logic                    write_lagged_i,
    input logic                    write_back_i,
    input logic [             1:0] queued_i,
    input logic [SOFT_ENTRIES-1:0] valid_i,
    input logic [    RECORD_W-1:0] records_i     [SOFT_ENTRIES]
);

  logic [1:0][BANK_DEPTH-1:0] owed_q;
  logic [SOFT_ENTRIES-1:0] valid_prev_q;
  logic [RECORD_W-1:0] records_prev_q[SOFT_ENTRIES];
  logic hdr_prev_q;
  logic dropped_q;
  logic load_end_prev_q;
  logic [ENTRY_W-1:0] entry_prev_q;
  int unsigned range_end_q;
  int unsigned claim_addr;
  int unsigned start_entry;

  function automatic int unsigned ceil_groups(int unsigned count, lift_e z);
    int unsigned group_size;
    group_size = LANES / lift_size(z);
    if (group_size == 0) begin
      group_size = 1;
    end
    return (count + group_size - 1) / group_size;
  endfunction

  // A read and a write on one bank in one cycle would lose the read
  for (genvar b = 0; b < 2; b++) begin : g_bank
    bank_one_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(bank_read_i[b] && bank_write_i[b]))
    else $error("soft bank %0d read and written in one cycle", b);
  end

  // Columns owed a write-back, by bank and word: set when the group passes
  // the column, cleared by its write
  assign claim_addr = int'(entry_i) * PAIRS + int'(claim_col_i) / 2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (bank_write_i[b]) begin
          owed_q[b][write_addr_i] <= 1'b0;
        end
      end
      if (claim_i) begin
        owed_q[claim_col_i[0]][claim_addr] <= 1'b1;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_order
    read_after_write_back :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_read_i[b] |-> !owed_q[b][read_addr_i])
    else $error("soft entry column read before the earlier group wrote it back");

    write_back_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_write_i[b] |-> owed_q[b][write_addr_i])
    else $error("soft entry column written back that no group passed");
  end

  start_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> owed_q == '0)
  else $error("soft group started before the last write-backs drained");

  sum_before_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_lagged_i && write_back_i |-> queued_i != '0)
  else $error("soft write-back due before its column's sum");

  // A record turns valid only in the cycle after its group's load ended
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_prev_q <= '0;
      load_end_prev_q <= 1'b0;
      entry_prev_q <= '0;
      hdr_prev_q <= 1'b0;
    end else begin
      valid_prev_q <= valid_i;
      load_end_prev_q <= load_end_i;
      entry_prev_q <= entry_i;
      hdr_prev_q <= hdr_valid_i;
    end
  end

  // Record contents carry no reset, so they are compared with ===
  always_ff @(posedge clk_i) begin
    records_prev_q <= records_i;
  end

  for (genvar e = 0; e < SOFT_ENTRIES; e++) begin : g_record
    record_after_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i[e] && !valid_prev_q[e] |-> load_end_prev_q && (entry_prev_q == ENTRY_W'(e)))
    else $error("soft record %0d turned valid outside the end of its load", e);
  end

  // A store group finds its own entry and the rest of its burst's range
  // not valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_end_q <= 0;
    end else if (hdr_valid_i && (hdr_soft_i == SOFT_STORE)) begin
      range_end_q <= int'(hdr_sbuf_i) + ceil_groups(int'(hdr_ncw_i), hdr_z_i);
    end
  end

  assign start_entry = int'(sbuf_i) + ceil_groups(int'(cw_base_i), z_i);

  for (genvar e = 0; e < SOFT_ENTRIES; e++) begin : g_store
    store_range_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        start_i && (soft_i == SOFT_STORE) && (e >= start_entry) && (e < range_end_q) |-> !valid_i[e])
    else $error("store group loaded with entry %0d of its range still valid", e);
  end

  // A group that starts with its burst's drop bit set writes neither bank
  // and changes no record. The flag holds until the next group starts, and
  // only a store header may clear valid bits meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= 1'b0;
    end else if (start_i) begin
      dropped_q <= drop_i;
    end
  end

  drop_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dropped_q |-> bank_write_i == '0)
  else $error("soft bank written by a group that started with its drop bit set");

  for (genvar e = 0; e < SOFT_ENTRIES; e++) begin : g_drop
    drop_no_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dropped_q |-> (records_i[e] === records_prev_q[e]) && !(valid_i[e] && !valid_prev_q[e]) &&
        (hdr_prev_q || (valid_i[e] == valid_prev_q[e])))
    else $error("soft record %0d changed by a group that started with its drop bit set", e);
  end

endmodule
