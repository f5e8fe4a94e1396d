// Proof harness: ordering of the decoder's soft buffer
module ssn_ldpc_soft_formal
  import ssn_pkg::*;
#(
    parameter int unsigned LANES = 96,
    parameter int unsigned LLR_W = 5,
    parameter int unsigned SOFT_ENTRIES = 2,
    parameter int unsigned COLS = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Burst header, taken while the decoder is idle
    input logic               hdr_i,
    input soft_e              hdr_soft_i,
    input logic  [SBUF_W-1:0] hdr_sbuf_i,
    input logic  [ NCW_W-1:0] hdr_ncw_i,
    input lift_e              hdr_z_i,

    // Group taken, its pool reads and the end of its load
    input logic             take_i,
    input logic [ KB_W-1:0] kb_i,
    input logic [NCW_W-1:0] cw_base_i,
    input logic [      3:0] group_cw_i,
    input logic [COL_W-1:0] stored_cols_i,
    input logic             drop_i,
    input logic             kill_i,
    input logic             read_i,
    input logic             done_i
);

  localparam int unsigned PAIRS = COLS / 2;
  localparam int unsigned BANK_DEPTH = SOFT_ENTRIES * PAIRS;
  localparam int unsigned BANK_ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int unsigned ENTRY_W = (SOFT_ENTRIES > 1) ? $clog2(SOFT_ENTRIES) : 1;
  localparam int unsigned COUNT_W = 4;

  logic idle;
  logic [1:0][BANK_DEPTH-1:0] owed_q;
  logic claim_q;
  logic [COL_W-1:0] claim_col_q;
  logic [BANK_ADDR_W-1:0] claim_addr;
  logic write_back;

  // Burst: the last header's fields, which every group until the next one
  // carries, and the codewords its groups have passed
  soft_e burst_soft_q;
  logic [SBUF_W-1:0] burst_sbuf_q;
  lift_e burst_z_q;
  logic [COUNT_W-1:0] burst_ncw_q;
  logic [COUNT_W:0] burst_next_q;
  logic burst_q;
  logic [NCW_W+1:0] range_end;

  // Loader: the group being loaded, its reads and the last three cycles
  logic load_q;
  logic [COL_W-1:0] stored_q;
  logic [COL_W-1:0] reads_q;
  logic [2:0] read_recent_q;
  logic group_soft_q;
  logic group_drop_q;
  logic [ENTRY_W-1:0] group_entry_q;
  logic [NCW_W+1:0] take_entry;
  logic take_soft;

  ssn_ldpc_soft #(
      .LANES       (LANES),
      .LLR_W       (LLR_W),
      .SOFT_ENTRIES(SOFT_ENTRIES),
      .COLS        (COLS)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hdr_valid_i  (hdr_i),
      .hdr_soft_i   (hdr_soft_i),
      .hdr_sbuf_i   (hdr_sbuf_i),
      .hdr_ncw_i    (hdr_ncw_i),
      .hdr_z_i      (hdr_z_i),
      .start_i      (take_i),
      .soft_i       (burst_soft_q),
      .sbuf_i       (burst_sbuf_q),
      .z_i          (burst_z_q),
      .kb_i         (kb_i),
      .cw_base_i    (cw_base_i),
      .group_cw_i   (group_cw_i),
      .stored_cols_i(stored_cols_i),
      .drop_i       (drop_i),
      .kill_i       (kill_i),
      .done_i       (done_i),
      .read_i       (read_i),
      .new_llr_i    ('0),
      .app_llr_o    (),
      .idle_o       (idle),
      .combined_o   (),
      .mismatch_o   ()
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

  // Codewords per group at a lifting size, and entries for a count
  function automatic logic [NCW_W:0] group_size(lift_e z);
    return (NCW_W + 1)'(LANES / lift_size(z));
  endfunction

  function automatic logic [NCW_W:0] groups(logic [NCW_W-1:0] count, lift_e z);
    return ((NCW_W + 1)'(count) + group_size(z) - 1'b1) / group_size(z);
  endfunction

  assign range_end = (NCW_W + 2)'(burst_sbuf_q) + (NCW_W + 2)'(groups(
      NCW_W'(burst_ncw_q), burst_z_q
  ));
  assign take_entry = (NCW_W + 2)'(burst_sbuf_q) + (NCW_W + 2)'(groups(cw_base_i, burst_z_q));
  assign take_soft = ((burst_soft_q == SOFT_STORE) || (burst_soft_q == SOFT_COMBINE)) &&
      (take_entry < (NCW_W + 2)'(SOFT_ENTRIES));

  // Headers and groups: one beat a cycle, only while the decoder and the
  // soft buffer are idle, and the groups of a burst in codeword order
  always_comb begin
    if (rst_ni) begin
      if (hdr_i) begin
        assume (!take_i && !load_q && idle);
        assume (hdr_soft_i != SOFT_RSVD);
        // Counts stay small to keep the proof fast. A soft burst that fits
        // two entries has at most four codewords.
        assume (hdr_ncw_i < NCW_W'(2 ** COUNT_W));
        assume (lift_size(hdr_z_i) <= LANES);
        if (hdr_soft_i != SOFT_OFF) begin
          assume (hdr_ncw_i != '0);
          assume ((NCW_W + 2)'(hdr_sbuf_i) + (NCW_W + 2)'(groups(
              hdr_ncw_i, hdr_z_i
          )) <= (NCW_W + 2)'(SOFT_ENTRIES));
        end
      end
      if (take_i) begin
        assume (burst_q && !load_q && idle);
        assume (group_cw_i != '0 && (NCW_W + 1)'(group_cw_i) <= group_size(burst_z_q));
        assume ((NCW_W + 1)'(cw_base_i) % group_size(burst_z_q) == '0);
        assume ((NCW_W + 1)'(cw_base_i) >= (NCW_W + 1)'(burst_next_q));
        assume ((NCW_W + 1)'(cw_base_i) + (NCW_W + 1)'(group_cw_i) <= (NCW_W + 1)'(burst_ncw_q));
        assume (stored_cols_i <= COL_W'(COLS));
      end

      // Pool reads from the cycle after the take, as many as the group has
      // stored columns. The load ends once the data of the last read has
      // arrived, three cycles after it.
      assume (!read_i || (load_q && reads_q != stored_q));
      assume (!done_i || (load_q && reads_q == stored_q && read_recent_q == '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q <= 1'b0;
      burst_soft_q <= SOFT_OFF;
      burst_sbuf_q <= '0;
      burst_z_q <= LIFT_48;
      burst_ncw_q <= '0;
      burst_next_q <= '0;
      load_q <= 1'b0;
      stored_q <= '0;
      reads_q <= '0;
      read_recent_q <= '0;
      group_soft_q <= 1'b0;
      group_drop_q <= 1'b0;
      group_entry_q <= '0;
    end else begin
      if (hdr_i) begin
        burst_q <= 1'b1;
        burst_soft_q <= hdr_soft_i;
        burst_sbuf_q <= hdr_sbuf_i;
        burst_z_q <= hdr_z_i;
        burst_ncw_q <= COUNT_W'(hdr_ncw_i);
        burst_next_q <= '0;
      end
      read_recent_q <= {read_recent_q[1:0], read_i};
      if (take_i) begin
        burst_next_q <= (COUNT_W + 1)'(cw_base_i) + (COUNT_W + 1)'(group_cw_i);
        load_q <= 1'b1;
        stored_q <= stored_cols_i;
        reads_q <= '0;
        group_soft_q <= take_soft;
        group_drop_q <= drop_i;
        group_entry_q <= ENTRY_W'(take_entry);
      end else begin
        if (read_i) begin
          reads_q <= reads_q + 1'b1;
        end
        if (done_i) begin
          load_q <= 1'b0;
        end
      end
    end
  end

  // Columns owed a write-back, per bank and word. The soft buffer reads an
  // entry column in the cycle after its pool read, and the column is owed
  // from the end of that cycle until the bank is written there.
  assign write_back = load_q && group_soft_q && !group_drop_q;
  assign claim_addr = BANK_ADDR_W'(group_entry_q) * BANK_ADDR_W'(PAIRS) +
      BANK_ADDR_W'(claim_col_q[COL_W-1:1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      claim_q <= 1'b0;
      claim_col_q <= '0;
    end else begin
      claim_q <= read_i && write_back;
      claim_col_q <= reads_q;
      for (int unsigned b = 0; b < 2; b++) begin
        if (u_dut.bank_write[b]) begin
          owed_q[b][u_dut.write_addr] <= 1'b0;
        end
      end
      if (claim_q) begin
        owed_q[claim_col_q[0]][claim_addr] <= 1'b1;
      end
    end
  end

  // Records: last cycle's valid bits and contents, whether the load of a
  // group that writes back ended then, on which entry, and whether a
  // dropped group was taken or held then
  logic [SOFT_ENTRIES-1:0] valid_prev_q;
  logic [$bits(lift_e)+KB_W+4+SOFT_COL_W-1:0] record_prev_q[SOFT_ENTRIES];
  logic load_end_prev_q;
  logic hdr_prev_q;
  logic group_drop_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_prev_q <= '0;
      load_end_prev_q <= 1'b0;
      hdr_prev_q <= 1'b0;
      group_drop_prev_q <= 1'b0;
    end else begin
      valid_prev_q <= u_dut.valid_q;
      load_end_prev_q <= done_i && write_back;
      hdr_prev_q <= hdr_i;
      group_drop_prev_q <= take_i ? (take_soft && drop_i) : (group_soft_q && group_drop_q);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < SOFT_ENTRIES; e++) begin
      record_prev_q[e] <= u_dut.rec_q[e];
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      for (int unsigned b = 0; b < 2; b++) begin
        // no read and write on one bank in one cycle
        assert (!(u_dut.bank_read[b] && u_dut.bank_write[b]));

        // no read of a column that an earlier group still owes
        assert (!u_dut.bank_read[b] || !owed_q[b][u_dut.read_addr]);

        // write-backs only of owed columns
        assert (!u_dut.bank_write[b] || owed_q[b][u_dut.write_addr]);
      end

      // a group starts only once the last one has written everything back
      assert (!take_i || owed_q == '0);

      for (int unsigned e = 0; e < SOFT_ENTRIES; e++) begin
        // valid only in the cycle after the end of a load of that entry
        assert (!u_dut.valid_q[e] || valid_prev_q[e] ||
                (load_end_prev_q && group_entry_q == ENTRY_W'(e)));

        // a store group finds its entry and the rest of its range cleared
        assert (!(take_i && take_soft && burst_soft_q == SOFT_STORE &&
                  (NCW_W + 2)'(e) >= take_entry && (NCW_W + 2)'(e) < range_end) ||
                !u_dut.valid_q[e]);

        // a dropped group leaves the records alone until the next group is
        // taken, and only a store header clears valid bits meanwhile
        assert (!group_drop_prev_q || (u_dut.rec_q[e] == record_prev_q[e] &&
                                       (u_dut.valid_q[e] == valid_prev_q[e] ||
                                        (hdr_prev_q && !u_dut.valid_q[e]))));
      end

      // and writes nothing back
      assert (!(group_soft_q && group_drop_q) || u_dut.bank_write == '0);
    end
  end

  // Cover points: a combine read, a write-back in the cycle the load ends,
  // a header that clears a valid record, a dropped group's read, every
  // record valid
  always_comb begin
    if (rst_ni) begin
      cover (u_dut.bank_read != '0);
      cover (u_dut.bank_write != '0 && done_i);
      cover (hdr_prev_q && (valid_prev_q & ~u_dut.valid_q) != '0);
      cover (load_q && group_soft_q && group_drop_q && read_i);
      cover (u_dut.valid_q == '1);
    end
  end

endmodule
