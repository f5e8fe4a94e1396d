// Payload packing and CRC check. Columns from the decoder are gathered into
// 384-bit words (three beats) in one of two codeword slots of a RAM, and each
// word runs through a 128-bit-per-cycle CRC on its way in, so crc_ok is known
// before the first beat of the packet leaves. While one slot is sent the
// other fills. The burst trailer goes to the controller once the last packet
// has left, with the CRC and iteration results filled in.
module ssn_out
  import ssn_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  ldpc_out_valid_i,
    output logic                  ldpc_out_ready_o,
    input  ssn_hard_t             ldpc_out_beat_i,
    input  logic      [LANES-1:0] ldpc_out_bits_i,

    output logic                             m_axis_tvalid_o,
    input  logic                             m_axis_tready_i,
    output logic           [AXIS_DATA_W-1:0] m_axis_tdata_o,
    output logic           [AXIS_KEEP_W-1:0] m_axis_tkeep_o,
    output logic                             m_axis_tlast_o,
    output ssn_axis_user_t                   m_axis_tuser_o,

    output logic       out_ctl_valid_o,
    output ssn_burst_t out_ctl_burst_o,

    input logic [SEQ_N-1:0] ctl_kill_i
);

  localparam int unsigned WORD_W = 3 * AXIS_DATA_W;
  localparam int unsigned WORDS = (BG_SYS_COLS * Z_MAX + WORD_W - 1) / WORD_W;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned ADDR_W = $clog2(SLOTS * WORDS);
  localparam int unsigned WORD_IDX_W = $clog2(WORDS);
  localparam int unsigned BEAT_W = 5;
  localparam int unsigned KBITS_W = 12;
  localparam int unsigned HALF_W = AXIS_DATA_W / 2;

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_FILL,
    SLOT_CHECK,
    SLOT_READY,
    SLOT_SEND
  } slot_state_e;

  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [SLOT_W-1:0]      air_slot;
    logic [NCW_W-1:0]       cw;
    logic                   last_cw;
    logic                   converged;
    logic                   crc_ok;
    logic [BEAT_W-1:0]      beats;
    logic [AXIS_KEEP_W-1:0] keep_last;
  } slot_info_t;

  // Slots
  slot_state_e                      slot_state_q  [SLOTS];
  slot_info_t                       slot_info_q   [SLOTS];
  logic                             fill_ptr_q;
  logic                             send_ptr_q;

  // Column gathering
  logic           [     WORD_W-1:0] gather_q;
  logic           [     WORD_W-1:0] gather_next;
  logic           [ WORD_IDX_W-1:0] fill_word_q;
  logic                             fill_first_q;

  // CRC stage
  logic                             stage_valid_q;
  logic           [     WORD_W-1:0] stage_word_q;
  logic           [            1:0] stage_third_q;
  logic                             stage_first_q;
  logic                             stage_last_q;
  logic                             stage_slot_q;
  logic           [      CRC_W-1:0] crc_q;
  logic           [      CRC_W-1:0] crc_next;
  logic                             crc_final_q;
  logic           [      CRC_W-1:0] share_low;
  logic           [      CRC_W-1:0] share_high;
  logic           [      CRC_W-1:0] share_low_q;
  logic           [      CRC_W-1:0] share_high_q;
  logic                             share_valid_q;
  logic                             share_first_q;
  logic                             share_last_q;
  logic                             share_slot_q;
  logic                             crc_slot_q;
  logic                             stage_free;

  // Sender
  logic                             send_active_q;
  logic                             send_slot_q;
  logic           [     BEAT_W-1:0] send_beat_q;
  logic           [            1:0] send_third_q;
  logic           [ WORD_IDX_W-1:0] send_word_q;
  logic                             primed_q;
  logic                             can_load;
  logic                             load;
  logic                             load_last;
  logic                             load_kill;
  logic                             start;
  logic                             drop;
  logic                             read_en;
  logic           [     ADDR_W-1:0] read_addr;
  logic           [     WORD_W-1:0] read_word;
  logic           [AXIS_DATA_W-1:0] send_bits;

  // Burst results
  logic           [     ITER_W-1:0] iters_max_q;
  logic           [      NCW_W-1:0] crc_pass_q;
  logic           [      NCW_W-1:0] cw_done_q;

  // Input decode
  logic                             in_fire;
  logic                             in_data;
  logic                             in_killed;
  logic           [            2:0] per_word_log;
  logic           [            2:0] col_place;
  logic                             word_done;
  logic                             in_ready;
  logic           [    KBITS_W-1:0] kbits;
  logic           [    KBITS_W-1:0] payload_bits;
  logic                             write_en;
  logic           [     ADDR_W-1:0] write_addr;
  logic                             busy;
  logic                             fill_kill;

  // Output register
  logic                             tvalid_q;
  logic           [AXIS_DATA_W-1:0] tdata_q;
  logic           [AXIS_KEEP_W-1:0] tkeep_q;
  logic                             tlast_q;
  ssn_axis_user_t                   tuser_q;
  logic                             ctl_valid_q;
  ssn_burst_t                       ctl_burst_q;

  function automatic logic [CRC_W-1:0] crc_step_half(logic [CRC_W-1:0] crc,
                                                     logic [HALF_W-1:0] bits);
    logic [CRC_W-1:0] state;
    state = crc;
    for (int b = 0; b < HALF_W; b++) begin
      logic feedback;
      feedback = state[CRC_W-1] ^ bits[b];
      state = {state[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
    return state;
  endfunction

  function automatic logic [CRC_W-1:0] crc_step(logic [CRC_W-1:0] crc,
                                                logic [AXIS_DATA_W-1:0] bits);
    logic [CRC_W-1:0] state;
    state = crc;
    for (int b = 0; b < AXIS_DATA_W; b++) begin
      logic feedback;
      feedback = state[CRC_W-1] ^ bits[b];
      state = {state[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
    return state;
  endfunction

  // Input slice, so that the ready seen by the decoder comes from a flop and
  // the decode below starts from registers
  localparam int unsigned IN_W = $bits(ssn_hard_t) + LANES;

  logic                  in_valid;
  ssn_hard_t             in_beat;
  logic      [LANES-1:0] in_bits;

  ssn_skid #(
      .WIDTH(IN_W)
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ldpc_out_valid_i),
      .in_ready_o (ldpc_out_ready_o),
      .in_data_i  ({ldpc_out_beat_i, ldpc_out_bits_i}),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o ({in_beat, in_bits})
  );

  // Kill bits, registered on entry so that the 256-way selects start from
  // flops. A kill is held until the trailer passes, so a cycle late is enough.
  logic [SEQ_N-1:0] kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= '0;
    end else begin
      kill_q <= ctl_kill_i;
    end
  end

  // Columns per 384-bit word: 8, 4, 2 or 1 for Z = 48 to 384
  assign per_word_log = 3'(3 - int'(in_beat.burst.desc.z));
  assign col_place = 3'(in_beat.col) & ((3'(1) << per_word_log) - 1'b1);
  assign word_done = (col_place == ((3'(1) << per_word_log) - 1'b1)) || in_beat.last_col;
  assign in_data = in_valid && (in_beat.kind == BEAT_DATA);
  assign in_killed = kill_q[in_beat.burst.seq];
  assign stage_free = !stage_valid_q || (stage_third_q == 2'd2);
  assign busy = (slot_state_q[0] != SLOT_FREE) || (slot_state_q[1] != SLOT_FREE) || tvalid_q;

  // Packet length
  always_comb begin
    kbits = KBITS_W'((KBITS_W'(in_beat.burst.desc.kb) * KBITS_W'(CHUNK_LANES))
                     << in_beat.burst.desc.z);
    payload_bits = kbits - KBITS_W'(CRC_W);
  end

  // Gather the column into its place in the word; a word's first column
  // clears the rest so that the last word of a codeword is zero padded
  always_comb begin
    gather_next = gather_q;
    for (int z = 0; z < 4; z++) begin
      if ((Z_MIN << z) <= LANES && int'(in_beat.burst.desc.z) == z) begin
        for (int p = 0; p < WORD_W; p++) begin
          if (col_place == 3'(p / (Z_MIN << z))) begin
            gather_next[p] = in_bits[p%(Z_MIN<<z)];
          end else if (col_place == '0) begin
            gather_next[p] = 1'b0;
          end
        end
      end
    end
  end

  // Input handshake
  always_comb begin
    in_ready = 1'b0;
    if (in_valid) begin
      case (in_beat.kind)
        BEAT_DATA: begin
          if (in_killed) begin
            in_ready = 1'b1;
          end else if (in_beat.col == '0) begin
            in_ready = (slot_state_q[fill_ptr_q] == SLOT_FREE) && (!word_done || stage_free);
          end else begin
            in_ready = (slot_state_q[fill_ptr_q] == SLOT_FILL) && (!word_done || stage_free);
          end
        end
        BEAT_TRL: begin
          in_ready = !busy && !send_active_q;
        end
        default: begin
          in_ready = 1'b1;
        end
      endcase
    end
  end

  assign in_fire = in_ready && in_valid;
  assign write_en = in_fire && in_data && !in_killed && word_done;
  assign write_addr = ADDR_W'(fill_ptr_q ? WORDS : 0) +
      ((in_beat.col == '0) ? '0 : ADDR_W'(fill_word_q));
  assign fill_kill = (slot_state_q[fill_ptr_q] == SLOT_FILL) && kill_q[slot_info_q[fill_ptr_q].seq];

  always_ff @(posedge clk_i) begin
    if (in_fire && in_data && !in_killed) begin
      gather_q <= gather_next;
    end
  end

  // Fill side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ptr_q   <= 1'b0;
      fill_word_q  <= '0;
      fill_first_q <= 1'b0;
    end else begin
      if (in_fire && in_data && !in_killed) begin
        if (in_beat.col == '0) begin
          fill_first_q <= 1'b1;
          fill_word_q  <= '0;
        end
        if (word_done) begin
          fill_word_q  <= (in_beat.col == '0) ? WORD_IDX_W'(1) : fill_word_q + 1'b1;
          fill_first_q <= 1'b0;
          if (in_beat.last_col) begin
            fill_ptr_q <= !fill_ptr_q;
          end
        end
      end
    end
  end

  // CRC stage
  function automatic logic [AXIS_DATA_W-1:0] third_of(logic [WORD_W-1:0] word, logic [1:0] third);
    case (third)
      2'd1: return word[AXIS_DATA_W+:AXIS_DATA_W];
      2'd2: return word[2*AXIS_DATA_W+:AXIS_DATA_W];
      default: return word[0+:AXIS_DATA_W];
    endcase
  endfunction

  // The CRC is linear, so the shares of the two 64-bit halves of the low
  // third of the stage word are formed in one cycle and combined with the
  // register's share in the next; the wide XOR trees stay out of the feedback
  assign share_low = crc_step_half('0, stage_word_q[HALF_W-1:0]);
  assign share_high = crc_step_half('0, stage_word_q[AXIS_DATA_W-1:HALF_W]);
  assign crc_next = crc_step(
      share_first_q ? CRC_INIT : crc_q, '0
  ) ^ crc_step_half(
      share_low_q, '0
  ) ^ share_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_third_q <= '0;
      crc_final_q <= 1'b0;
      crc_slot_q <= 1'b0;
      share_valid_q <= 1'b0;
      share_last_q <= 1'b0;
      share_slot_q <= 1'b0;
    end else begin
      share_valid_q <= stage_valid_q;
      share_last_q  <= stage_valid_q && (stage_third_q == 2'd2) && stage_last_q;
      crc_final_q   <= share_valid_q && share_last_q;
      if (stage_valid_q) begin
        share_slot_q <= stage_slot_q;
      end
      if (share_valid_q) begin
        crc_slot_q <= share_slot_q;
      end
      if (write_en) begin
        stage_valid_q <= 1'b1;
        stage_third_q <= '0;
      end else if (stage_valid_q) begin
        stage_third_q <= stage_third_q + 1'b1;
        if (stage_third_q == 2'd2) begin
          stage_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      share_low_q   <= share_low;
      share_high_q  <= share_high;
      share_first_q <= stage_first_q && (stage_third_q == '0);
      stage_word_q  <= stage_word_q >> AXIS_DATA_W;
    end
    if (share_valid_q) begin
      crc_q <= crc_next;
    end
    if (write_en) begin
      stage_word_q  <= gather_next;
      stage_first_q <= (in_beat.col == '0) || fill_first_q;
      stage_last_q  <= in_beat.last_col;
      stage_slot_q  <= fill_ptr_q;
    end
  end

  // Slot states
  assign start = !send_active_q && (slot_state_q[send_ptr_q] == SLOT_READY);
  assign drop  = start && kill_q[slot_info_q[send_ptr_q].seq];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_state_q[s] <= SLOT_FREE;
      end
    end else begin
      if (in_fire && in_data && !in_killed && in_beat.last_col) begin
        slot_state_q[fill_ptr_q] <= SLOT_CHECK;
      end else if (in_fire && in_data && !in_killed && (in_beat.col == '0)) begin
        slot_state_q[fill_ptr_q] <= SLOT_FILL;
      end else if (fill_kill) begin
        slot_state_q[fill_ptr_q] <= SLOT_FREE;
      end
      if (crc_final_q && (slot_state_q[crc_slot_q] == SLOT_CHECK)) begin
        slot_state_q[crc_slot_q] <= SLOT_READY;
      end
      if (drop) begin
        slot_state_q[send_ptr_q] <= SLOT_FREE;
      end else if (start) begin
        slot_state_q[send_ptr_q] <= SLOT_SEND;
      end
      if (load && load_last) begin
        slot_state_q[send_slot_q] <= SLOT_FREE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire && in_data && !in_killed) begin
      if (in_beat.col == '0) begin
        slot_info_q[fill_ptr_q].seq <= in_beat.burst.seq;
        slot_info_q[fill_ptr_q].air_slot <= in_beat.burst.desc.slot;
        slot_info_q[fill_ptr_q].cw <= in_beat.cw;
        slot_info_q[fill_ptr_q].beats <= BEAT_W'((payload_bits + KBITS_W'(AXIS_DATA_W - 1)) >> 7);
        slot_info_q[fill_ptr_q].keep_last <= (payload_bits[6:3] == '0) ? '1 :
            AXIS_KEEP_W'((AXIS_KEEP_W'(1) << payload_bits[6:3]) - 1'b1);
      end
      if (in_beat.last_col) begin
        slot_info_q[fill_ptr_q].last_cw   <= in_beat.last_cw;
        slot_info_q[fill_ptr_q].converged <= in_beat.converged;
      end
    end
    if (crc_final_q) begin
      slot_info_q[crc_slot_q].crc_ok <= (crc_q == '0);
    end
  end

  // Sender: a word is read once and held on the RAM output for its three beats
  assign can_load = !tvalid_q || m_axis_tready_i;
  assign send_bits = third_of(read_word, send_third_q);
  assign load = send_active_q && primed_q && can_load;
  assign load_kill = kill_q[slot_info_q[send_slot_q].seq];
  assign load_last = (send_beat_q == slot_info_q[send_slot_q].beats - 1'b1) || load_kill;

  always_comb begin
    read_en   = 1'b0;
    read_addr = ADDR_W'(send_ptr_q ? WORDS : 0);
    if (start && !drop) begin
      read_en = 1'b1;
    end else if (load && !load_last && (send_third_q == 2'd2)) begin
      read_en   = 1'b1;
      read_addr = ADDR_W'(send_slot_q ? WORDS : 0) + ADDR_W'(send_word_q + 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_active_q <= 1'b0;
      send_slot_q <= 1'b0;
      send_ptr_q <= 1'b0;
      send_beat_q <= '0;
      send_third_q <= '0;
      send_word_q <= '0;
      primed_q <= 1'b0;
    end else begin
      if (drop) begin
        send_ptr_q <= !send_ptr_q;
      end else if (start) begin
        send_active_q <= 1'b1;
        send_slot_q <= send_ptr_q;
        send_ptr_q <= !send_ptr_q;
        send_beat_q <= '0;
        send_third_q <= '0;
        send_word_q <= '0;
      end
      primed_q <= read_en || (primed_q && !(load && load_last));
      if (load) begin
        if (load_last) begin
          send_active_q <= 1'b0;
        end else begin
          send_beat_q  <= send_beat_q + 1'b1;
          send_third_q <= (send_third_q == 2'd2) ? '0 : send_third_q + 1'b1;
          if (send_third_q == 2'd2) begin
            send_word_q <= send_word_q + 1'b1;
          end
        end
      end
    end
  end

  ssn_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(SLOTS * WORDS)
  ) u_buffer (
      .clk_i  (clk_i),
      .re_i   (read_en),
      .raddr_i(read_addr),
      .rdata_o(read_word),
      .we_i   (write_en),
      .waddr_i(write_addr),
      .wdata_i(gather_next)
  );

  // Output register; payload bit c(8m+t) goes to bit 7-t of byte m
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
    end else if (can_load) begin
      tvalid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      for (int byte_lane = 0; byte_lane < AXIS_KEEP_W; byte_lane++) begin
        for (int t = 0; t < 8; t++) begin
          tdata_q[8*byte_lane+7-t] <= send_bits[8*byte_lane+t];
        end
      end
      tkeep_q <= (send_beat_q == slot_info_q[send_slot_q].beats - 1'b1) ?
          slot_info_q[send_slot_q].keep_last : '1;
      tlast_q <= load_last;
      tuser_q.aborted <= load_kill;
      tuser_q.converged <= slot_info_q[send_slot_q].converged;
      tuser_q.crc_ok <= slot_info_q[send_slot_q].crc_ok;
      tuser_q.last_cw <= slot_info_q[send_slot_q].last_cw;
      tuser_q.cw <= slot_info_q[send_slot_q].cw;
      tuser_q.slot <= slot_info_q[send_slot_q].air_slot;
      tuser_q.seq <= slot_info_q[send_slot_q].seq;
    end
  end

  assign m_axis_tvalid_o = tvalid_q;
  assign m_axis_tdata_o  = tdata_q;
  assign m_axis_tkeep_o  = tkeep_q;
  assign m_axis_tlast_o  = tlast_q;
  assign m_axis_tuser_o  = tuser_q;

  // Burst results and trailer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iters_max_q <= '0;
      crc_pass_q  <= '0;
      cw_done_q   <= '0;
      ctl_valid_q <= 1'b0;
    end else begin
      ctl_valid_q <= 1'b0;
      if (in_fire && (in_beat.kind == BEAT_HDR)) begin
        iters_max_q <= '0;
        crc_pass_q  <= '0;
        cw_done_q   <= '0;
      end
      if (in_fire && in_data && in_beat.last_col && (in_beat.iters > iters_max_q)) begin
        iters_max_q <= in_beat.iters;
      end
      if (load && load_last && !load_kill) begin
        cw_done_q <= cw_done_q + 1'b1;
        if (slot_info_q[send_slot_q].crc_ok) begin
          crc_pass_q <= crc_pass_q + 1'b1;
        end
      end
      if (in_fire && (in_beat.kind == BEAT_TRL)) begin
        ctl_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire && (in_beat.kind == BEAT_TRL)) begin
      ctl_burst_q <= in_beat.burst;
      ctl_burst_q.iters_max <= iters_max_q;
      ctl_burst_q.crc_pass <= crc_pass_q;
      ctl_burst_q.cw_done <= cw_done_q;
    end
  end

  assign out_ctl_valid_o = ctl_valid_q;
  assign out_ctl_burst_o = ctl_burst_q;

endmodule
