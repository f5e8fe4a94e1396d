// Soft buffer for combining retransmissions. It follows the loader column by
// column: for each pool column read it reads the same buffer column of the
// group's entry one cycle later, and in the loader's arrival stage it hands
// back sat(entry + new) for a matching combine, or the new LLRs otherwise.
// That value is written back into the entry three columns behind the reads,
// so that a read and a write always fall in different banks, and the last
// three write-backs drain after the group's last read. Entry records sit in
// flops and are updated when the group's load ends.
module ssn_ldpc_soft
  import ssn_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned LLR_W = 6,
    parameter int unsigned SOFT_ENTRIES = 8,
    // Buffer columns per entry, reduced only by the proof
    parameter int unsigned COLS = SOFT_COLS
) (
    input logic clk_i,
    input logic rst_ni,

    // Burst headers
    input logic               hdr_valid_i,
    input soft_e              hdr_soft_i,
    input logic  [SBUF_W-1:0] hdr_sbuf_i,
    input logic  [ NCW_W-1:0] hdr_ncw_i,
    input lift_e              hdr_z_i,

    // Group load
    input logic               start_i,
    input soft_e              soft_i,
    input logic  [SBUF_W-1:0] sbuf_i,
    input lift_e              z_i,
    input logic  [  KB_W-1:0] kb_i,
    input logic  [ NCW_W-1:0] cw_base_i,
    input logic  [       3:0] group_cw_i,
    input logic  [ COL_W-1:0] stored_cols_i,
    input logic               drop_i,
    input logic               kill_i,
    input logic               done_i,

    // Columns of the load
    input  logic                        read_i,
    input  logic [LANES-1:0][LLR_W-1:0] new_llr_i,
    output logic [LANES-1:0][LLR_W-1:0] app_llr_o,

    output logic idle_o,
    output logic combined_o,
    output logic mismatch_o
);

  localparam int unsigned PAIRS = COLS / 2;
  localparam int unsigned BANK_DEPTH = SOFT_ENTRIES * PAIRS;
  localparam int unsigned BANK_ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int unsigned WORD_W = LANES * LLR_W;
  localparam int unsigned ENTRY_W = (SOFT_ENTRIES > 1) ? $clog2(SOFT_ENTRIES) : 1;
  localparam int unsigned GROUP_LOG = $clog2(LANES / Z_MIN);
  // Write-back lag in columns read. It must be odd, so that the write falls
  // in the other bank, and at least three, so that the sum is in a flop.
  localparam int unsigned LAG = 3;
  localparam int unsigned QUEUE_W = 2;
  localparam logic signed [LLR_W:0] LLR_MAX = (LLR_W + 1)'(2 ** (LLR_W - 1) - 1);

  typedef struct packed {
    lift_e                 z;
    logic [KB_W-1:0]       kb;
    logic [3:0]            cw;
    logic [SOFT_COL_W-1:0] held;
  } record_t;

  // Entry index of a codeword count: sbuf + ceil(count / G), G = LANES / Z
  function automatic logic [NCW_W:0] entry_of(logic [SBUF_W-1:0] sbuf, logic [NCW_W-1:0] count,
                                              lift_e z);
    int unsigned shift;
    logic [NCW_W-1:0] whole;
    logic part;
    shift = (int'(z) < GROUP_LOG) ? GROUP_LOG - int'(z) : 0;
    whole = count >> shift;
    part  = (count & ((NCW_W'(1) << shift) - NCW_W'(1))) != '0;
    return (NCW_W + 1)'(sbuf) + (NCW_W + 1)'(whole) + (NCW_W + 1)'(part);
  endfunction

  function automatic logic [LLR_W-1:0] sat_add(logic [LLR_W-1:0] a, logic [LLR_W-1:0] b);
    logic signed [LLR_W:0] sum;
    sum = (LLR_W + 1)'($signed(a)) + (LLR_W + 1)'($signed(b));
    if (sum > LLR_MAX) begin
      return LLR_W'(LLR_MAX);
    end else if (sum < -LLR_MAX) begin
      return LLR_W'(-LLR_MAX);
    end
    return LLR_W'(sum);
  endfunction

  // Records
  logic [SOFT_ENTRIES-1:0] valid_q;
  record_t rec_q[SOFT_ENTRIES];
  logic [NCW_W:0] hdr_end;
  logic [NCW_W:0] start_entry;
  logic start;
  record_t rec_read;
  logic rec_valid;
  logic rec_match;

  // Group state
  logic busy_q;
  logic first_q;
  logic done_seen_q;
  logic killed_q;
  logic combine_req_q;
  logic combine_q;
  logic write_back_q;
  logic [ENTRY_W-1:0] entry_q;
  logic [BANK_ADDR_W-1:0] base_q;
  record_t group_q;
  logic [SOFT_COL_W-1:0] held_q;
  logic combined_q;
  logic mismatch_q;
  logic load_end;
  logic killed;

  // Column pipeline: read at t, entry read at t + 1, entry data into a flop
  // at t + 2, sum at t + 3 beside the loader's arrival stage
  logic [SOFT_COL_W-1:0] read_col_q;
  logic [SOFT_COL_W-1:0] reads_done_q;
  logic p1_valid_q;
  logic [SOFT_COL_W-1:0] p1_col_q;
  logic p2_valid_q;
  logic p2_read_q;
  logic p2_bank_q;
  logic p3_valid_q;
  logic [LANES-1:0][LLR_W-1:0] entry_llr_q;
  logic [LANES-1:0][LLR_W-1:0] sum_llr;

  // Write-back queue and bank ports
  logic [LAG-1:0][WORD_W-1:0] slot_q;
  logic [WORD_W-1:0] write_data;
  logic [QUEUE_W-1:0] push_slot_q;
  logic [QUEUE_W-1:0] pop_slot_q;
  logic [QUEUE_W-1:0] queued_q;
  logic [SOFT_COL_W-1:0] write_col_q;
  logic push;
  logic write_lagged;
  logic write_drain;
  logic write_go;
  logic read_go;
  logic [BANK_ADDR_W-1:0] read_addr;
  logic [BANK_ADDR_W-1:0] write_addr;
  logic [1:0] bank_read;
  logic [1:0] bank_write;
  logic [1:0][WORD_W-1:0] bank_rdata;
  logic pipe_empty;

  // Header of a store burst: clear the valid bits of its whole range
  assign hdr_end = entry_of(hdr_sbuf_i, hdr_ncw_i, hdr_z_i);

  // Group start. An entry past the buffer never happens with the
  // controller's descriptor checks; such a group is loaded without soft.
  assign start_entry = entry_of(sbuf_i, cw_base_i, z_i);
  assign start = start_i && (start_entry < (NCW_W + 1)'(SOFT_ENTRIES)) &&
      ((soft_i == SOFT_STORE) || (soft_i == SOFT_COMBINE));

  // Selects are loops so that no read passes the last entry of a build
  // whose entry count is not a power of two
  always_comb begin
    rec_read  = rec_q[0];
    rec_valid = valid_q[0];
    for (int unsigned e = 1; e < SOFT_ENTRIES; e++) begin
      if (entry_q == ENTRY_W'(e)) begin
        rec_read  = rec_q[e];
        rec_valid = valid_q[e];
      end
    end
  end

  assign rec_match = rec_valid && (rec_read.z == group_q.z) && (rec_read.kb == group_q.kb) &&
      (rec_read.cw == group_q.cw);

  assign load_end = busy_q && !done_seen_q && done_i;
  assign killed = killed_q || (kill_i && !first_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned e = 0; e < SOFT_ENTRIES; e++) begin
        if (load_end && write_back_q && (entry_q == ENTRY_W'(e))) begin
          valid_q[e] <= !killed;
        end
        if (hdr_valid_i && (hdr_soft_i == SOFT_STORE) &&
            ((NCW_W + 1)'(e) >= (NCW_W + 1)'(hdr_sbuf_i)) && ((NCW_W + 1)'(e) < hdr_end)) begin
          valid_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < SOFT_ENTRIES; e++) begin
      if (load_end && write_back_q && (entry_q == ENTRY_W'(e))) begin
        rec_q[e] <= '{
            z: group_q.z,
            kb: group_q.kb,
            cw: group_q.cw,
            held: (combine_q && (held_q > group_q.held)) ? held_q : group_q.held
        };
      end
    end
  end

  // Group control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      first_q <= 1'b0;
      done_seen_q <= 1'b0;
      killed_q <= 1'b0;
      combine_req_q <= 1'b0;
      combine_q <= 1'b0;
      write_back_q <= 1'b0;
      entry_q <= '0;
      combined_q <= 1'b0;
      mismatch_q <= 1'b0;
    end else begin
      first_q <= start;
      if (start) begin
        busy_q <= 1'b1;
        done_seen_q <= 1'b0;
        killed_q <= 1'b0;
        combine_req_q <= soft_i == SOFT_COMBINE;
        combine_q <= 1'b0;
        write_back_q <= !drop_i;
        entry_q <= ENTRY_W'(start_entry);
      end else begin
        if (first_q) begin
          combine_q <= combine_req_q && rec_match;
        end
        if (load_end) begin
          done_seen_q <= 1'b1;
        end
        if (busy_q && !done_seen_q && killed) begin
          killed_q <= 1'b1;
        end
        if (busy_q && (done_seen_q || load_end) && pipe_empty) begin
          busy_q <= 1'b0;
        end
      end

      // Burst flags, from the header to the trailer
      if (hdr_valid_i) begin
        combined_q <= 1'b0;
        mismatch_q <= 1'b0;
      end else if (first_q && combine_req_q) begin
        combined_q <= combined_q || rec_match;
        mismatch_q <= mismatch_q || !rec_match;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      group_q <= '{z: z_i, kb: kb_i, cw: group_cw_i, held: SOFT_COL_W'(stored_cols_i)};
    end
    if (first_q) begin
      base_q <= BANK_ADDR_W'(entry_q) * BANK_ADDR_W'(PAIRS);
      held_q <= rec_read.held;
    end
  end

  // Column pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_col_q <= '0;
      reads_done_q <= '0;
      p1_valid_q <= 1'b0;
      p1_col_q <= '0;
      p2_valid_q <= 1'b0;
      p2_read_q <= 1'b0;
      p2_bank_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= read_i && busy_q;
      p2_valid_q <= p1_valid_q;
      p2_read_q  <= read_go;
      p2_bank_q  <= p1_col_q[0];
      p3_valid_q <= p2_valid_q;
      if (start) begin
        read_col_q   <= '0;
        reads_done_q <= '0;
      end else begin
        if (read_i && busy_q) begin
          read_col_q <= read_col_q + 1'b1;
          p1_col_q   <= read_col_q;
        end
        if (p1_valid_q) begin
          reads_done_q <= reads_done_q + 1'b1;
        end
      end
    end
  end

  // Entry columns at or beyond the held count read as zero
  assign read_go   = p1_valid_q && combine_q && (p1_col_q < held_q);
  assign read_addr = base_q + BANK_ADDR_W'(p1_col_q[SOFT_COL_W-1:1]);

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      entry_llr_q <= p2_read_q ? bank_rdata[p2_bank_q] : '0;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < LANES; r++) begin
      sum_llr[r] = sat_add(entry_llr_q[r], new_llr_i[r]);
    end
  end

  assign app_llr_o = (p3_valid_q && combine_q) ? sum_llr : new_llr_i;

  // Write-back of column i - LAG in the cycle that reads column i, and after
  // the last read the rest drain one per cycle. Column i - LAG was read at
  // least LAG cycles before column i, so its sum is already in the queue.
  assign push = p3_valid_q && write_back_q;
  assign write_lagged = p1_valid_q && (p1_col_q >= SOFT_COL_W'(LAG));
  assign write_drain = busy_q && !first_q && (reads_done_q == group_q.held) && (queued_q != '0);
  assign write_go = write_back_q && (write_lagged || write_drain);
  assign write_addr = base_q + BANK_ADDR_W'(write_col_q[SOFT_COL_W-1:1]);
  assign pipe_empty = (reads_done_q == group_q.held) && !p1_valid_q && !p2_valid_q && !p3_valid_q &&
      (queued_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_slot_q <= '0;
      pop_slot_q <= '0;
      queued_q <= '0;
      write_col_q <= '0;
    end else if (start) begin
      push_slot_q <= '0;
      pop_slot_q <= '0;
      queued_q <= '0;
      write_col_q <= '0;
    end else begin
      if (push) begin
        push_slot_q <= (push_slot_q == QUEUE_W'(LAG - 1)) ? '0 : push_slot_q + 1'b1;
      end
      if (write_go) begin
        pop_slot_q  <= (pop_slot_q == QUEUE_W'(LAG - 1)) ? '0 : pop_slot_q + 1'b1;
        write_col_q <= write_col_q + 1'b1;
      end
      queued_q <= queued_q + QUEUE_W'(push) - QUEUE_W'(write_go);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < LAG; q++) begin
      if (push && (push_slot_q == QUEUE_W'(q))) begin
        slot_q[q] <= app_llr_o;
      end
    end
  end

  always_comb begin
    write_data = slot_q[0];
    for (int unsigned q = 1; q < LAG; q++) begin
      if (pop_slot_q == QUEUE_W'(q)) begin
        write_data = slot_q[q];
      end
    end
  end

  // Banks: even and odd buffer columns
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic [BANK_ADDR_W-1:0] addr;

    assign bank_read[b] = read_go && (p1_col_q[0] == b[0]);
    assign bank_write[b] = write_go && (write_col_q[0] == b[0]);
    assign addr = bank_write[b] ? write_addr : read_addr;

    ssn_ram_1p #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (bank_read[b] || bank_write[b]),
        .we_i   (bank_write[b]),
        .addr_i (addr),
        .wdata_i(write_data),
        .rdata_o(bank_rdata[b])
    );
  end

  assign idle_o = !busy_q;
  assign combined_o = combined_q;
  assign mismatch_o = mismatch_q;

endmodule
