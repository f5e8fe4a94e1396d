// One FFT pipeline shared by the antenna pair 2*PIPE and 2*PIPE+1. It drops
// the cyclic prefix and starts a frame on a symbol's first windowed sample
// once the previous frame is out and the symbol's ring slot is free, so the
// chain never has to stall. After the last sample it flushes with zeros at
// full rate, then reads the pilot bins (the preamble's even bins, which borrow
// the last slot) back in carrier order into the event queue, followed by a
// SYM event. A killed burst's open frame is padded with zeros so that it
// completes and its slot is handed back.
module ssn_fft_pipe
  import ssn_pkg::*;
  import ssn_fft_pkg::*;
#(
    parameter int unsigned PIPE = 0,
    parameter int unsigned NANT = 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         feed_valid_i,
    output logic                         feed_ready_o,
    input  ssn_feed_t                    feed_beat_i,
    input  logic       [  SYM_LEN_W-1:0] backoff_i,
    input  logic       [      SEQ_N-1:0] kill_i,
    input  logic                         free_valid_i,
    input  logic       [RING_SLOT_W-1:0] free_slot_i,
    input  logic                         handover_valid_i,
    input  logic                         release_valid_i,
    input  logic       [RING_SLOT_W-1:0] release_slot_i,
    output logic                         ring_we_o,
    output logic       [      ANT_W-1:0] ring_ant_o,
    output logic       [RING_SLOT_W-1:0] ring_slot_o,
    output logic                         ring_bank_o,
    output logic       [     PAIR_W-1:0] ring_addr_o,
    output ssn_iq_t                      ring_data_o,
    output logic                         read_en_o,
    output logic       [      ANT_W-1:0] read_ant_o,
    output logic                         read_bank_o,
    output logic       [     PAIR_W-1:0] read_addr_o,
    input  ssn_iq_t                      read_data_i,
    output logic                         take_valid_o,
    output logic       [RING_SLOT_W-1:0] take_slot_o,
    output logic                         self_release_o,
    output logic       [ RING_SLOTS-1:0] busy_o,
    output logic                         evt_valid_o,
    input  logic                         evt_ready_i,
    output fft_event_t                   evt_o,
    output ssn_burst_t                   burst_o
);

  localparam int unsigned EVEN_ANT = 2 * PIPE;
  localparam int unsigned ODD_ANT = 2 * PIPE + 1;
  localparam int unsigned EVT_COUNT_W = $clog2(EVT_DEPTH + 1);
  localparam int unsigned BURST_COUNT_W = $clog2(BURST_DEPTH + 1);

  // Feed register slice, closed until the first cycle after reset
  logic alive_q;
  logic slice_ready;
  logic head_valid;
  logic head_pop;
  ssn_feed_t head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign feed_ready_o = slice_ready && alive_q;

  ssn_pipe #(
      .WIDTH($bits(ssn_feed_t))
  ) u_feed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (feed_valid_i && alive_q),
      .in_ready_o (slice_ready),
      .in_data_i  (feed_beat_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head)
  );

  // Burst context
  logic in_burst_q;
  logic hdr_wait_q;
  logic [SEQ_W-1:0] seq_q;
  nfft_e nfft_q;
  cp_e cp_q;
  logic [SYM_LEN_W-1:0] backoff_q;
  logic [STAGES-1:0] scale_q;
  logic even_q;
  logic odd_q;
  logic l2_q;
  logic single_odd_q;
  logic [SYM_LEN_W-1:0] win_first_q;
  logic [SYM_LEN_W-1:0] win_last_q;
  logic kill_q;
  logic killed_q;
  logic n1024;
  logic active_even;
  logic active_odd;
  logic [SYM_LEN_W-1:0] cp_len;
  logic [SYM_LEN_W-1:0] backoff_used;

  logic is_hdr;
  logic is_trl;
  logic is_data;
  logic hdr_take;
  logic trl_take;

  assign n1024 = (nfft_q == NFFT_1024);
  assign active_even = head.burst.desc.ant[EVEN_ANT];
  assign active_odd = (ODD_ANT < NANT) && head.burst.desc.ant[ODD_ANT%NANT_MAX];
  assign cp_len = SYM_LEN_W'(cp_samples(nfft_q, cp_q));
  assign backoff_used = (backoff_q > cp_len) ? cp_len : backoff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst_q <= 1'b0;
      hdr_wait_q <= 1'b0;
      seq_q <= '0;
      nfft_q <= NFFT_512;
      cp_q <= CP_1_16;
      backoff_q <= '0;
      scale_q <= '0;
      even_q <= 1'b0;
      odd_q <= 1'b0;
      l2_q <= 1'b0;
      single_odd_q <= 1'b0;
      win_first_q <= '0;
      win_last_q <= '0;
      kill_q <= 1'b0;
      killed_q <= 1'b0;
    end else begin
      hdr_wait_q <= hdr_take;
      if (hdr_take) begin
        in_burst_q <= 1'b1;
        seq_q <= head.burst.seq;
        nfft_q <= head.burst.desc.nfft;
        cp_q <= head.burst.desc.cp;
        backoff_q <= backoff_i;
        // Bit s scales the s-th butterfly in use; at 512 points that is stage s+1
        scale_q <= (head.burst.desc.nfft == NFFT_1024) ? head.burst.scale : head.burst.scale << 1;
        even_q <= active_even;
        odd_q <= active_odd;
        l2_q <= active_even && active_odd;
        single_odd_q <= !active_even && active_odd;
      end else if (trl_take) begin
        in_burst_q <= 1'b0;
      end
      // Window from the latched context, ready one cycle after the header
      win_first_q <= cp_len - backoff_used;
      win_last_q <= cp_len - backoff_used + (n1024 ? SYM_LEN_W'(NFFT_MAX - 1) : SYM_LEN_W'(NFFT_MAX / 2 - 1));
      kill_q <= kill_i[seq_q];
      if (hdr_take) begin
        killed_q <= 1'b0;
      end else if (in_burst_q && kill_q && !hdr_wait_q) begin
        killed_q <= 1'b1;
      end
    end
  end

  // Frame control
  logic frame_q;
  logic [POS_W-1:0] frame_pos_q;
  logic [POS_W-1:0] frame_last;
  logic pend_q;
  logic [POS_W-1:0] flush_left_q;
  logic [POS_W-1:0] flush_count;
  logic sym_due_q;
  logic frame_pre_q;
  logic [SYM_W-1:0] frame_sym_q;
  logic [RING_SLOT_W-1:0] frame_slot_q;
  logic [RING_SLOT_W-1:0] head_slot;
  logic [RING_SLOTS-1:0] busy_q;
  logic [RING_SLOTS-1:0] reader_q;

  logic windowed;
  logic room;
  logic can_start;
  logic tick_real;
  logic tick_pad;
  logic tick_flush;
  logic tick;
  logic restart;
  logic frame_end;
  logic sym_push;

  logic [EVT_COUNT_W-1:0] evt_count;
  logic evt_in_ready;
  logic burst_in_ready;

  assign frame_last = n1024 ? (l2_q ? POS_W'(2 * NFFT_MAX - 1) : POS_W'(NFFT_MAX - 1))
                            : (l2_q ? POS_W'(NFFT_MAX - 1) : POS_W'(NFFT_MAX / 2 - 1));

  assign is_hdr = head_valid && (head.kind == BEAT_HDR);
  assign is_trl = head_valid && (head.kind == BEAT_TRL);
  assign is_data = head_valid && (head.kind == BEAT_DATA || head.kind == BEAT_SYM);
  assign windowed = in_burst_q && (head.ant_odd ? odd_q : even_q) && (head.idx >= win_first_q) &&
      (head.idx <= win_last_q);
  assign room = (evt_count <= EVT_COUNT_W'(EVT_DEPTH - 2));
  assign head_slot = head.pre ? RING_SLOT_W'(PRE_SLOT) : head.sym[RING_SLOT_W-1:0];
  assign can_start = !pend_q && !busy_q[head_slot];

  // Zeros that push the last bin of a frame out of the delay lines
  assign flush_count = n1024 ? (l2_q ? POS_W'(2 * (NFFT_MAX - 1)) : POS_W'(NFFT_MAX - 1))
                             : (l2_q ? POS_W'(NFFT_MAX - 2) : POS_W'(NFFT_MAX / 2 - 1));

  assign tick_real = is_data && windowed && !killed_q && !hdr_wait_q && (frame_q || can_start);
  assign tick_pad = frame_q && killed_q;
  assign tick_flush = pend_q && !frame_q && (flush_left_q != '0);
  assign tick = tick_real || tick_pad || tick_flush;
  assign restart = tick_real && !frame_q;
  assign frame_end = (tick_real || tick_pad) && frame_q && (frame_pos_q == frame_last);

  assign hdr_take = is_hdr && !in_burst_q && !pend_q && evt_in_ready && burst_in_ready;
  assign trl_take = is_trl && in_burst_q && !pend_q && !frame_q && !hdr_wait_q && evt_in_ready &&
      burst_in_ready;
  assign head_pop = hdr_take || trl_take || tick_real ||
      (is_data && (!in_burst_q || (!hdr_wait_q && (!windowed || killed_q))));

  assign take_valid_o = restart;
  assign take_slot_o = head_slot;
  assign self_release_o = sym_push && frame_pre_q;
  assign busy_o = busy_q;

  // Output side signals
  logic fire;
  logic fire_last;
  logic fire_lane;
  logic fire_used;
  logic [CARRIER_W-1:0] fire_carrier;
  ssn_iq_t fire_iq;
  logic fire_sat;
  logic bin_push;

  // Pilot read-back
  logic read_active_q;
  logic read_lane_q;
  logic [CARRIER_W-1:0] read_carrier_q;
  logic [CARRIER_W-1:0] read_left_q;
  logic read_pend_q;
  logic [ANT_W-1:0] read_ant_q;
  logic [CARRIER_W-1:0] read_pend_carrier_q;
  logic read_issue;
  logic [CARRIER_W-1:0] half_used;
  logic [CARRIER_W-1:0] read_first;
  logic [CARRIER_W-1:0] read_count;
  logic [CARRIER_W-1:0] read_next;
  logic [ANT_W-1:0] read_ant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= 1'b0;
      frame_pos_q <= '0;
      pend_q <= 1'b0;
      flush_left_q <= '0;
      sym_due_q <= 1'b0;
      frame_pre_q <= 1'b0;
      frame_sym_q <= '0;
      frame_slot_q <= '0;
      read_active_q <= 1'b0;
      read_lane_q <= 1'b0;
      read_carrier_q <= '0;
      read_left_q <= '0;
      read_pend_q <= 1'b0;
      read_ant_q <= '0;
      read_pend_carrier_q <= '0;
      busy_q <= '0;
      reader_q <= '0;
    end else begin
      if (restart) begin
        frame_q <= 1'b1;
        frame_pos_q <= POS_W'(1);
        frame_pre_q <= head.pre;
        frame_sym_q <= head.sym;
        frame_slot_q <= head_slot;
      end else if (frame_end) begin
        frame_q <= 1'b0;
      end else if ((tick_real || tick_pad) && frame_q) begin
        frame_pos_q <= frame_pos_q + 1'b1;
      end

      if (restart) begin
        pend_q <= 1'b1;
      end else if (sym_push) begin
        pend_q <= 1'b0;
      end

      if (frame_end) begin
        flush_left_q <= flush_count;
      end else if (tick_flush) begin
        flush_left_q <= flush_left_q - 1'b1;
      end

      // Read back lane by lane, then announce the symbol
      read_pend_q <= read_issue;
      if (read_issue) begin
        read_ant_q <= read_ant;
        read_pend_carrier_q <= read_carrier_q;
      end
      if (fire && fire_last) begin
        read_active_q <= 1'b1;
        read_lane_q <= 1'b0;
        read_carrier_q <= read_first;
        read_left_q <= read_count - 1'b1;
      end else if (read_issue) begin
        if (read_left_q != '0) begin
          read_carrier_q <= read_next;
          read_left_q <= read_left_q - 1'b1;
        end else if (l2_q && !read_lane_q) begin
          read_lane_q <= 1'b1;
          read_carrier_q <= read_first;
          read_left_q <= read_count - 1'b1;
        end else begin
          read_active_q <= 1'b0;
        end
      end

      if (read_issue && read_left_q == '0 && !(l2_q && !read_lane_q)) begin
        sym_due_q <= 1'b1;
      end else if (sym_push) begin
        sym_due_q <= 1'b0;
      end

      // A slot is ours from the take, the equalizer's from the SYM beat; a
      // free pulse only returns slots that the equalizer holds, because in a
      // burst without our antennas we may already fill the same slot again
      for (int unsigned s = 0; s < RING_SLOTS; s++) begin
        if (take_valid_o && (take_slot_o == RING_SLOT_W'(s))) begin
          busy_q[s]   <= 1'b1;
          reader_q[s] <= 1'b0;
        end else if (release_slot_i == RING_SLOT_W'(s)) begin
          if (release_valid_i) begin
            busy_q[s] <= 1'b0;
          end else if (handover_valid_i) begin
            reader_q[s] <= 1'b1;
          end
        end
        if (self_release_o && (s == PRE_SLOT)) begin
          busy_q[s] <= 1'b0;
        end
        if (free_valid_i && (free_slot_i == RING_SLOT_W'(s)) && reader_q[s]) begin
          busy_q[s]   <= 1'b0;
          reader_q[s] <= 1'b0;
        end
      end
    end
  end

  // Datapath
  fft_tag_t chain_tag;
  fft_tag_t core_tag;
  logic signed [OUT_W-1:0] core_re;
  logic signed [OUT_W-1:0] core_im;

  assign chain_tag.valid = tick;
  assign chain_tag.first = restart;

  ssn_fft_core u_core (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .n1024_i(n1024),
      .l2_i   (l2_q),
      .scale_i(scale_q),
      .x_tag_i(chain_tag),
      .x_re_i (tick_real ? head.iq.i : '0),
      .x_im_i (tick_real ? head.iq.q : '0),
      .y_tag_o(core_tag),
      .y_re_o (core_re),
      .y_im_o (core_im)
  );

  ssn_fft_out u_out (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .n1024_i  (n1024),
      .l2_i     (l2_q),
      .y_tag_i  (core_tag),
      .y_re_i   (core_re),
      .y_im_i   (core_im),
      .fire_o   (fire),
      .last_o   (fire_last),
      .lane_o   (fire_lane),
      .used_o   (fire_used),
      .carrier_o(fire_carrier),
      .iq_o     (fire_iq),
      .sat_o    (fire_sat)
  );

  // Pilots of data symbol n sit on k = 3*(n mod 4) + 12*j; the preamble's
  // even bins are the even carriers below DC and the odd ones above
  assign half_used = n1024 ? CARRIER_W'(NUSED_MAX / 2) : CARRIER_W'(NUSED_MAX / 4);
  assign read_first = frame_pre_q ? '0 : CARRIER_W'({frame_sym_q[1:0], 1'b0}) + CARRIER_W'(frame_sym_q[1:0]);
  assign read_count = frame_pre_q ? half_used : (n1024 ? CARRIER_W'(NPILOT_MAX) : CARRIER_W'(NPILOT_MAX / 2));
  assign read_next = !frame_pre_q ? read_carrier_q + CARRIER_W'(PILOT_SPACING)
                   : (read_carrier_q == half_used - CARRIER_W'(2)) ? half_used + 1'b1 : read_carrier_q + CARRIER_W'(2);
  assign read_issue = read_active_q && room;
  assign read_ant = l2_q ? ANT_W'(EVEN_ANT + 32'(read_lane_q))
                         : (single_odd_q ? ANT_W'(ODD_ANT) : ANT_W'(EVEN_ANT));

  assign read_en_o = read_issue;
  assign read_ant_o = read_ant;
  assign read_bank_o = read_carrier_q[0];
  assign read_addr_o = PAIR_W'(read_carrier_q >> 1);

  assign bin_push = read_pend_q;
  assign sym_push = sym_due_q && !read_pend_q && evt_in_ready;

  // Ring write
  assign ring_we_o = fire && fire_used;
  assign ring_ant_o = l2_q ? ANT_W'(EVEN_ANT + 32'(fire_lane))
                           : (single_odd_q ? ANT_W'(ODD_ANT) : ANT_W'(EVEN_ANT));
  assign ring_slot_o = frame_slot_q;
  assign ring_bank_o = fire_carrier[0];
  assign ring_addr_o = PAIR_W'(fire_carrier >> 1);
  assign ring_data_o = fire_iq;

  // Saturation count
  logic [SAT_W-1:0] sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= '0;
    end else if (hdr_take) begin
      sat_q <= '0;
    end else if (fire && fire_used && fire_sat && (sat_q != '1)) begin
      sat_q <= sat_q + 1'b1;
    end
  end

  // Preamble empty-bin power. The preamble leaves the odd bins empty, so
  // their power is noise. The four odd bins nearest DC are left out, because
  // a DC residual ahead of the derotator moves to -CFO and lands there. The
  // squares move only while an empty bin is in them, and their rounded sum
  // takes a third stage.
  localparam int unsigned SQ_W = 2 * IQ_W;
  localparam int unsigned TERM_W = SQ_W - 8;
  logic empty_bin;
  logic empty_n1_q;
  logic empty_n2_q;
  logic empty_n3_q;
  logic square_en;
  logic [SQ_W-1:0] square_i_n2;
  logic [SQ_W-1:0] square_q_n2;
  logic [SQ_W:0] power_n2;
  logic [TERM_W-1:0] term_n3;
  logic [NOISE_SUM_W-1:0] noise_q;

  logic near_dc;

  assign near_dc = (fire_carrier >= half_used - CARRIER_W'(NOISE_DC_BINS - 1))
      && (fire_carrier <= half_used + CARRIER_W'(NOISE_DC_BINS - 2));
  assign empty_bin = fire && fire_used && frame_pre_q && (fire_carrier[0] ^ (fire_carrier >= half_used))
      && !near_dc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_n1_q <= 1'b0;
      empty_n2_q <= 1'b0;
      empty_n3_q <= 1'b0;
    end else begin
      empty_n1_q <= empty_bin;
      empty_n2_q <= empty_n1_q;
      empty_n3_q <= empty_n2_q;
    end
  end

  assign square_en = empty_bin || empty_n1_q;

  ssn_mul #(
      .A_W(IQ_W),
      .B_W(IQ_W)
  ) u_square_i (
      .clk_i(clk_i),
      .en_i (square_en),
      .a_i  (fire_iq.i),
      .b_i  (fire_iq.i),
      .p_o  (square_i_n2)
  );

  ssn_mul #(
      .A_W(IQ_W),
      .B_W(IQ_W)
  ) u_square_q (
      .clk_i(clk_i),
      .en_i (square_en),
      .a_i  (fire_iq.q),
      .b_i  (fire_iq.q),
      .p_o  (square_q_n2)
  );

  // Rounded to units of 256; the sum of two squares stays below 2^31 + 128
  assign power_n2 = (SQ_W + 1)'(square_i_n2) + (SQ_W + 1)'(square_q_n2) + (SQ_W + 1)'(128);

  always_ff @(posedge clk_i) begin
    if (empty_n2_q) begin
      term_n3 <= power_n2[8+:TERM_W];
    end
  end

  logic unused_power_bits;
  assign unused_power_bits = ^{power_n2[SQ_W], power_n2[7:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noise_q <= '0;
    end else if (hdr_take) begin
      noise_q <= '0;
    end else if (empty_n3_q) begin
      noise_q <= noise_q + NOISE_SUM_W'(term_n3);
    end
  end

  // Event and burst queues
  fft_event_t evt_in;
  logic evt_push;
  logic burst_push;
  logic burst_pop;
  logic burst_valid;
  logic [BURST_COUNT_W-1:0] burst_count;

  always_comb begin
    evt_in = '0;
    evt_in.pre = frame_pre_q;
    evt_in.sym = frame_sym_q;
    if (hdr_take) begin
      evt_in.kind = BEAT_HDR;
    end else if (trl_take) begin
      evt_in.kind  = BEAT_TRL;
      evt_in.sat   = sat_q;
      evt_in.noise = noise_q;
    end else if (bin_push) begin
      evt_in.kind = BEAT_DATA;
      evt_in.ant = read_ant_q;
      evt_in.carrier = read_pend_carrier_q;
      evt_in.iq = read_data_i;
    end else begin
      evt_in.kind = BEAT_SYM;
    end
  end

  assign evt_push = hdr_take || trl_take || bin_push || sym_push;
  assign burst_push = hdr_take || trl_take;
  assign burst_pop = evt_valid_o && evt_ready_i && (evt_o.kind == BEAT_HDR || evt_o.kind == BEAT_TRL);

  ssn_fifo #(
      .WIDTH($bits(fft_event_t)),
      .DEPTH(EVT_DEPTH)
  ) u_evt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (evt_push),
      .in_ready_o (evt_in_ready),
      .in_data_i  (evt_in),
      .out_valid_o(evt_valid_o),
      .out_ready_i(evt_ready_i),
      .out_data_o (evt_o),
      .count_o    (evt_count)
  );

  ssn_fifo #(
      .WIDTH($bits(ssn_burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (burst_push),
      .in_ready_o (burst_in_ready),
      .in_data_i  (head.burst),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst_o),
      .count_o    (burst_count)
  );

  logic unused;
  assign unused = ^{burst_valid, burst_count};

endmodule
