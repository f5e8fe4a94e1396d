// Miter for mutant 38: ssn_ldpc_soft and its mutant side by side from reset
module ssn_ldpc_soft_m38_formal #(
    parameter int WORD_W   = 576,
    parameter int ENTRIES  = 2,
    parameter int ENTRY_W  = 1,
    parameter int ADDR_W   = 6,
    parameter int RECORD_W = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        hdr_valid_i,
    input logic [ 1:0] hdr_soft_i,
    input logic [ 3:0] hdr_sbuf_i,
    input logic [11:0] hdr_ncw_i,
    input logic [ 1:0] hdr_z_i,

    input logic        start_i,
    input logic [ 1:0] soft_i,
    input logic [ 3:0] sbuf_i,
    input logic [ 1:0] z_i,
    input logic [ 3:0] kb_i,
    input logic [11:0] cw_base_i,
    input logic [ 3:0] group_cw_i,
    input logic [ 5:0] stored_cols_i,
    input logic        drop_i,
    input logic        done_i,

    // The decoder's registered kill bit of the group it holds
    input logic group_kill_i,

    input logic              read_i,
    input logic [WORD_W-1:0] new_llr_i,
    input logic [WORD_W-1:0] bank0_rdata_i,
    input logic [WORD_W-1:0] bank1_rdata_i
);

  // Kill input as the decoder drives it
  logic group_killed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_killed_q <= 1'b0;
    end else begin
      group_killed_q <= group_kill_i;
    end
  end

  // Both sides
  logic [WORD_W-1:0] gold_app_llr, gate_app_llr;
  logic gold_idle, gate_idle;
  logic gold_combined, gate_combined;
  logic gold_mismatch, gate_mismatch;
  logic [1:0] gold_en, gate_en;
  logic [1:0] gold_we, gate_we;
  logic [1:0][ADDR_W-1:0] gold_addr, gate_addr;
  logic [1:0][WORD_W-1:0] gold_wdata, gate_wdata;
  logic [1:0] gold_ram_clk, gate_ram_clk;

  logic [ENTRIES-1:0] gold_valid_q, gate_valid_q;
  logic [ENTRIES*RECORD_W-1:0] gold_rec_q, gate_rec_q;
  logic gold_busy_q, gate_busy_q;
  logic gold_first_q, gate_first_q;
  logic gold_done_seen_q, gate_done_seen_q;
  logic gold_killed_q, gate_killed_q;
  logic gold_combine_req_q, gate_combine_req_q;
  logic gold_combine_q, gate_combine_q;
  logic gold_write_back_q, gate_write_back_q;
  logic [ENTRY_W-1:0] gold_entry_q, gate_entry_q;
  logic [ADDR_W-1:0] gold_base_q, gate_base_q;
  logic [RECORD_W-1:0] gold_group_q, gate_group_q;
  logic [5:0] gold_held_q, gate_held_q;
  logic gold_combined_q, gate_combined_q;
  logic gold_mismatch_q, gate_mismatch_q;
  logic [5:0] gold_read_col_q, gate_read_col_q;
  logic [5:0] gold_reads_done_q, gate_reads_done_q;
  logic gold_p1_valid_q, gate_p1_valid_q;
  logic [5:0] gold_p1_col_q, gate_p1_col_q;
  logic gold_p2_valid_q, gate_p2_valid_q;
  logic gold_p2_read_q, gate_p2_read_q;
  logic gold_p2_bank_q, gate_p2_bank_q;
  logic gold_p3_valid_q, gate_p3_valid_q;
  logic [WORD_W-1:0] gold_entry_llr_q, gate_entry_llr_q;
  logic [3*WORD_W-1:0] gold_slot_q, gate_slot_q;
  logic [1:0] gold_push_slot_q, gate_push_slot_q;
  logic [1:0] gold_pop_slot_q, gate_pop_slot_q;
  logic [1:0] gold_queued_q, gate_queued_q;
  logic [5:0] gold_write_col_q, gate_write_col_q;

  ssn_ldpc_soft_gold u_gold (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .hdr_valid_i              (hdr_valid_i),
      .hdr_soft_i               (hdr_soft_i),
      .hdr_sbuf_i               (hdr_sbuf_i),
      .hdr_ncw_i                (hdr_ncw_i),
      .hdr_z_i                  (hdr_z_i),
      .start_i                  (start_i),
      .soft_i                   (soft_i),
      .sbuf_i                   (sbuf_i),
      .z_i                      (z_i),
      .kb_i                     (kb_i),
      .cw_base_i                (cw_base_i),
      .group_cw_i               (group_cw_i),
      .stored_cols_i            (stored_cols_i),
      .drop_i                   (drop_i),
      .kill_i                   (group_killed_q),
      .done_i                   (done_i),
      .read_i                   (read_i),
      .new_llr_i                (new_llr_i),
      .app_llr_o                (gold_app_llr),
      .idle_o                   (gold_idle),
      .combined_o               (gold_combined),
      .mismatch_o               (gold_mismatch),
      .\g_bank[0].u_ram.clk_i   (gold_ram_clk[0]),
      .\g_bank[0].u_ram.en_i    (gold_en[0]),
      .\g_bank[0].u_ram.we_i    (gold_we[0]),
      .\g_bank[0].u_ram.addr_i  (gold_addr[0]),
      .\g_bank[0].u_ram.wdata_i (gold_wdata[0]),
      .\g_bank[0].u_ram.rdata_o (bank0_rdata_i),
      .\g_bank[1].u_ram.clk_i   (gold_ram_clk[1]),
      .\g_bank[1].u_ram.en_i    (gold_en[1]),
      .\g_bank[1].u_ram.we_i    (gold_we[1]),
      .\g_bank[1].u_ram.addr_i  (gold_addr[1]),
      .\g_bank[1].u_ram.wdata_i (gold_wdata[1]),
      .\g_bank[1].u_ram.rdata_o (bank1_rdata_i),
      .valid_q                  (gold_valid_q),
      .rec_q                    (gold_rec_q),
      .busy_q                   (gold_busy_q),
      .first_q                  (gold_first_q),
      .done_seen_q              (gold_done_seen_q),
      .killed_q                 (gold_killed_q),
      .combine_req_q            (gold_combine_req_q),
      .combine_q                (gold_combine_q),
      .write_back_q             (gold_write_back_q),
      .entry_q                  (gold_entry_q),
      .base_q                   (gold_base_q),
      .group_q                  (gold_group_q),
      .held_q                   (gold_held_q),
      .combined_q               (gold_combined_q),
      .mismatch_q               (gold_mismatch_q),
      .read_col_q               (gold_read_col_q),
      .reads_done_q             (gold_reads_done_q),
      .p1_valid_q               (gold_p1_valid_q),
      .p1_col_q                 (gold_p1_col_q),
      .p2_valid_q               (gold_p2_valid_q),
      .p2_read_q                (gold_p2_read_q),
      .p2_bank_q                (gold_p2_bank_q),
      .p3_valid_q               (gold_p3_valid_q),
      .entry_llr_q              (gold_entry_llr_q),
      .slot_q                   (gold_slot_q),
      .push_slot_q              (gold_push_slot_q),
      .pop_slot_q               (gold_pop_slot_q),
      .queued_q                 (gold_queued_q),
      .write_col_q              (gold_write_col_q)
  );

  // The gate's banks return what the gold's return, which is sound while
  // the pins of the two are asserted equal below
  ssn_ldpc_soft_gate u_gate (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .hdr_valid_i              (hdr_valid_i),
      .hdr_soft_i               (hdr_soft_i),
      .hdr_sbuf_i               (hdr_sbuf_i),
      .hdr_ncw_i                (hdr_ncw_i),
      .hdr_z_i                  (hdr_z_i),
      .start_i                  (start_i),
      .soft_i                   (soft_i),
      .sbuf_i                   (sbuf_i),
      .z_i                      (z_i),
      .kb_i                     (kb_i),
      .cw_base_i                (cw_base_i),
      .group_cw_i               (group_cw_i),
      .stored_cols_i            (stored_cols_i),
      .drop_i                   (drop_i),
      .kill_i                   (group_killed_q),
      .done_i                   (done_i),
      .read_i                   (read_i),
      .new_llr_i                (new_llr_i),
      .app_llr_o                (gate_app_llr),
      .idle_o                   (gate_idle),
      .combined_o               (gate_combined),
      .mismatch_o               (gate_mismatch),
      .\g_bank[0].u_ram.clk_i   (gate_ram_clk[0]),
      .\g_bank[0].u_ram.en_i    (gate_en[0]),
      .\g_bank[0].u_ram.we_i    (gate_we[0]),
      .\g_bank[0].u_ram.addr_i  (gate_addr[0]),
      .\g_bank[0].u_ram.wdata_i (gate_wdata[0]),
      .\g_bank[0].u_ram.rdata_o (bank0_rdata_i),
      .\g_bank[1].u_ram.clk_i   (gate_ram_clk[1]),
      .\g_bank[1].u_ram.en_i    (gate_en[1]),
      .\g_bank[1].u_ram.we_i    (gate_we[1]),
      .\g_bank[1].u_ram.addr_i  (gate_addr[1]),
      .\g_bank[1].u_ram.wdata_i (gate_wdata[1]),
      .\g_bank[1].u_ram.rdata_o (bank1_rdata_i),
      .valid_q                  (gate_valid_q),
      .rec_q                    (gate_rec_q),
      .busy_q                   (gate_busy_q),
      .first_q                  (gate_first_q),
      .done_seen_q              (gate_done_seen_q),
      .killed_q                 (gate_killed_q),
      .combine_req_q            (gate_combine_req_q),
      .combine_q                (gate_combine_q),
      .write_back_q             (gate_write_back_q),
      .entry_q                  (gate_entry_q),
      .base_q                   (gate_base_q),
      .group_q                  (gate_group_q),
      .held_q                   (gate_held_q),
      .combined_q               (gate_combined_q),
      .mismatch_q               (gate_mismatch_q),
      .read_col_q               (gate_read_col_q),
      .reads_done_q             (gate_reads_done_q),
      .p1_valid_q               (gate_p1_valid_q),
      .p1_col_q                 (gate_p1_col_q),
      .p2_valid_q               (gate_p2_valid_q),
      .p2_read_q                (gate_p2_read_q),
      .p2_bank_q                (gate_p2_bank_q),
      .p3_valid_q               (gate_p3_valid_q),
      .entry_llr_q              (gate_entry_llr_q),
      .slot_q                   (gate_slot_q),
      .push_slot_q              (gate_push_slot_q),
      .pop_slot_q               (gate_pop_slot_q),
      .queued_q                 (gate_queued_q),
      .write_col_q              (gate_write_col_q)
  );

  // Every register but killed_q
  logic state_equal;

  assign state_equal = (gold_valid_q == gate_valid_q) && (gold_rec_q == gate_rec_q) &&
      (gold_busy_q == gate_busy_q) && (gold_first_q == gate_first_q) &&
      (gold_done_seen_q == gate_done_seen_q) && (gold_combine_req_q == gate_combine_req_q) &&
      (gold_combine_q == gate_combine_q) && (gold_write_back_q == gate_write_back_q) &&
      (gold_entry_q == gate_entry_q) && (gold_base_q == gate_base_q) &&
      (gold_group_q == gate_group_q) && (gold_held_q == gate_held_q) &&
      (gold_combined_q == gate_combined_q) && (gold_mismatch_q == gate_mismatch_q) &&
      (gold_read_col_q == gate_read_col_q) && (gold_reads_done_q == gate_reads_done_q) &&
      (gold_p1_valid_q == gate_p1_valid_q) && (gold_p1_col_q == gate_p1_col_q) &&
      (gold_p2_valid_q == gate_p2_valid_q) && (gold_p2_read_q == gate_p2_read_q) &&
      (gold_p2_bank_q == gate_p2_bank_q) && (gold_p3_valid_q == gate_p3_valid_q) &&
      (gold_entry_llr_q == gate_entry_llr_q) && (gold_slot_q == gate_slot_q) &&
      (gold_push_slot_q == gate_push_slot_q) && (gold_pop_slot_q == gate_pop_slot_q) &&
      (gold_queued_q == gate_queued_q) && (gold_write_col_q == gate_write_col_q);

  // Reset in the first cycle, with both sides in the same state
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (state_equal);
      assume (gold_killed_q == gate_killed_q);
    end
  end

  // Load window: from the cycle after a group is taken to the cycle of
  // done_i. kill_held_q is set when the group's kill bit was seen in the
  // window in a cycle that was not the last.
  logic load_q;
  logic kill_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
      kill_held_q <= 1'b0;
    end else begin
      kill_held_q <= load_q && group_kill_i && !done_i;
      if (start_i) begin
        load_q <= 1'b1;
      end else if (done_i) begin
        load_q <= 1'b0;
      end
    end
  end

  // Input rules of the decoder: no group is taken while a load is under
  // way, and a kill bit seen during a load stays set until the load ends
  always_comb begin
    if (rst_ni) begin
      assume (!(start_i && load_q));
      assume (!kill_held_q || group_kill_i);
    end
  end

  // Outputs, bank pins and registers
  always_comb begin
    if (started_q) begin
      assert (gold_app_llr == gate_app_llr);
      assert (gold_idle == gate_idle);
      assert (gold_combined == gate_combined);
      assert (gold_mismatch == gate_mismatch);
      assert (gold_en == gate_en);
      assert (gold_we == gate_we);
      assert (gold_addr == gate_addr);
      assert (gold_wdata == gate_wdata);
      assert (state_equal);
    end
  end

  // Invariants that make the equality inductive: the mutant never sets
  // killed_q, and the original's is set only in a load whose kill bit is
  // still held
  always_comb begin
    if (started_q) begin
      assert (!gate_killed_q);
      assert (!(gold_first_q && gold_killed_q));
      assert (!(gold_busy_q && !gold_done_seen_q) || load_q);
      assert (!(gold_killed_q && gold_busy_q && !gold_done_seen_q) || kill_held_q);
      assert (!(gold_busy_q && !gold_done_seen_q && !gold_first_q) ||
              (kill_held_q == group_killed_q));
    end
  end

endmodule
