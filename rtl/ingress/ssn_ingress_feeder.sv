// Feeder of one FFT pipeline (antennas 2*PIPE and 2*PIPE+1). It replays a
// burst from the history RAMs as HDR, every sample of the preamble and data
// symbols, then TRL, derotated by the burst's CFO. Reads issue only against
// output credit, so the rotator pipeline never has to stall; a sample that is
// not yet written holds the feeder, one that is already overwritten is read
// anyway and marks the burst with drop.
module ssn_ingress_feeder
  import ssn_pkg::*;
#(
    parameter int unsigned PIPE = 0,
    parameter bit HAS_ODD = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       burst_take_i,
    input  ssn_burst_t burst_i,
    output logic       burst_ready_o,

    input  logic                      hist_busy_i,
    input  logic    [     TIME_W-1:0] hist_written_i,
    output logic    [            1:0] hist_re_o,
    output logic    [HIST_ADDR_W-1:0] hist_addr_o,
    input  ssn_iq_t [            1:0] hist_rdata_i,

    output logic              rd_valid_o,
    output logic [TIME_W-1:0] rd_time_o,
    output logic              overrun_o,
    output logic [ SEQ_W-1:0] overrun_seq_o,

    input logic [SEQ_N-1:0] kill_i,

    output logic      feed_valid_o,
    input  logic      feed_ready_i,
    output ssn_feed_t feed_beat_o
);

  localparam int unsigned PHASE_ACC_W = 24;
  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    beat_e                kind;
    logic                 drop;
    logic                 ant_odd;
    logic                 pre;
    logic [SYM_W-1:0]     sym;
    logic [SYM_LEN_W-1:0] idx;
  } side_t;

  localparam int unsigned SIDE_W = $bits(side_t);

  typedef struct packed {
    side_t   side;
    ssn_iq_t iq;
  } entry_t;

  typedef enum logic [2:0] {
    F_IDLE,
    F_HDR,
    F_DATA,
    F_TRL,
    F_DRAIN
  } state_e;

  state_e state_q;
  ssn_burst_t burst_q;
  logic drop_q;
  logic [1:0] ant_active_q;
  logic ant_odd_q;
  logic [SYM_W-1:0] sym_q;
  logic [SYM_LEN_W-1:0] idx_q;
  logic [SYM_LEN_W-1:0] sym_len_q;
  logic [TIME_W-1:0] time_q;
  logic [PHASE_ACC_W-1:0] phase_q;

  // Credit
  logic [COUNT_W-1:0] fifo_count;
  logic [COUNT_W-1:0] inflight_q;
  logic credit;
  logic issue;
  logic rotate_out_valid;

  assign credit = (32'(fifo_count) + 32'(inflight_q)) < FIFO_DEPTH;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (issue != rotate_out_valid) begin
      inflight_q <= issue ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  // Sample availability: lead_q counts written samples ahead of time_q and moves by
  // one step at most, so no wide subtraction sits in front of the read decision
  logic signed [TIME_W-1:0] lead_q;
  logic advance;
  logic available;
  logic overwritten;
  logic killed;
  logic header_only;
  logic last_beat;
  logic read_data;

  assign available = (lead_q > 0);
  assign overwritten = (lead_q > TIME_W'(HIST_DEPTH));
  assign advance = read_data && (ant_odd_q || !ant_active_q[1]);
  assign killed = kill_i[burst_q.seq];
  assign header_only = burst_q.flags.missed || burst_q.flags.late ||
      burst_q.flags.coef_missing || burst_q.flags.aborted;
  assign last_beat = (sym_q == burst_q.desc.nsym) && (idx_q == sym_len_q - 1'b1) &&
      (ant_odd_q || !ant_active_q[1]);
  assign read_data = (state_q == F_DATA) && !killed && credit && !hist_busy_i && available;

  always_comb begin
    issue = 1'b0;
    case (state_q)
      F_HDR, F_TRL: issue = credit;
      F_DATA: issue = read_data;
      default: ;
    endcase
  end

  assign burst_ready_o = (state_q == F_IDLE);
  assign hist_re_o = {read_data && ant_odd_q, read_data && !ant_odd_q};
  assign hist_addr_o = time_q[HIST_ADDR_W-1:0];
  assign rd_valid_o = read_data;
  assign rd_time_o = time_q;

  // Sequencing
  logic [1:0] mask;
  logic trl_leaves;
  logic [SYM_LEN_W-1:0] sym_len;

  assign mask = {HAS_ODD ? burst_i.desc.ant[2*PIPE+1] : 1'b0, burst_i.desc.ant[2*PIPE]};
  assign sym_len = SYM_LEN_W'(nfft_points(
      burst_i.desc.nfft
  ) + cp_samples(
      burst_i.desc.nfft, burst_i.desc.cp
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= F_IDLE;
      drop_q <= 1'b0;
      overrun_o <= 1'b0;
      overrun_seq_o <= '0;
      burst_q <= '0;
      ant_active_q <= '0;
      ant_odd_q <= 1'b0;
      sym_q <= '0;
      idx_q <= '0;
      sym_len_q <= '0;
      time_q <= '0;
      phase_q <= '0;
      lead_q <= '0;
    end else begin
      overrun_o <= 1'b0;
      lead_q <= lead_q + TIME_W'(hist_busy_i) - TIME_W'(advance);
      case (state_q)
        F_IDLE: begin
          if (burst_take_i) begin
            state_q <= F_HDR;
            burst_q <= burst_i;
            drop_q <= 1'b0;
            ant_active_q <= mask;
            ant_odd_q <= !mask[0];
            sym_q <= '0;
            idx_q <= '0;
            sym_len_q <= sym_len;
            time_q <= burst_i.start;
            phase_q <= '0;
            lead_q <= hist_written_i + TIME_W'(hist_busy_i) - burst_i.start;
          end
        end
        F_HDR: begin
          if (issue) begin
            state_q <= (header_only || killed || ant_active_q == 2'b00) ? F_TRL : F_DATA;
          end
        end
        F_DATA: begin
          if (killed) begin
            state_q <= F_TRL;
          end else if (read_data) begin
            if (overwritten && !drop_q) begin
              drop_q <= 1'b1;
              overrun_o <= 1'b1;
              overrun_seq_o <= burst_q.seq;
            end
            if (!ant_odd_q && ant_active_q[1]) begin
              ant_odd_q <= 1'b1;
            end else begin
              ant_odd_q <= !ant_active_q[0];
              time_q <= time_q + 1'b1;
              phase_q <= phase_q + PHASE_ACC_W'(burst_q.cfo);
              if (idx_q == sym_len_q - 1'b1) begin
                idx_q <= '0;
                sym_q <= sym_q + 1'b1;
              end else begin
                idx_q <= idx_q + 1'b1;
              end
            end
            if (last_beat) begin
              state_q <= F_TRL;
            end
          end
        end
        F_TRL: begin
          if (issue) begin
            state_q <= F_DRAIN;
          end
        end
        default: begin
          if (trl_leaves) begin
            state_q <= F_IDLE;
          end
        end
      endcase
    end
  end

  // Token into the rotator, aligned with the RAM data
  logic token_valid_q;
  side_t token_side_q;
  logic [PHASE_ACC_W-1:0] token_phase_q;
  side_t issue_side;
  ssn_iq_t token_iq;

  always_comb begin
    issue_side = '0;
    issue_side.kind = (state_q == F_HDR) ? BEAT_HDR : (state_q == F_TRL) ? BEAT_TRL : BEAT_DATA;
    issue_side.drop = burst_q.flags.drop || (drop_q && state_q == F_TRL);
    if (state_q == F_DATA) begin
      issue_side.ant_odd = ant_odd_q;
      issue_side.pre = (sym_q == '0);
      issue_side.sym = (sym_q == '0) ? '0 : sym_q - 1'b1;
      issue_side.idx = idx_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
    end else begin
      token_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      token_side_q  <= issue_side;
      token_phase_q <= phase_q;
    end
  end

  assign token_iq = (token_side_q.kind != BEAT_DATA) ? '0 :
      token_side_q.ant_odd ? hist_rdata_i[1] : hist_rdata_i[0];

  // Derotation
  ssn_iq_t rotate_iq;
  logic [SIDE_W-1:0] rotate_side;

  ssn_ingress_rotate #(
      .SIDE_W(SIDE_W)
  ) u_rotate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(token_valid_q),
      .in_iq_i(token_iq),
      .in_phase_i(token_phase_q),
      .in_side_i(token_side_q),
      .out_valid_o(rotate_out_valid),
      .out_iq_o(rotate_iq),
      .out_side_o(rotate_side)
  );

  // Output queue
  entry_t push_entry;
  entry_t head;
  // Credit keeps room for every token in flight, so the push never waits
  /* verilator lint_off UNUSEDSIGNAL */
  logic   fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_entry.side = rotate_side;
  assign push_entry.iq   = rotate_iq;

  ssn_fifo_ram #(
      .WIDTH($bits(entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(rotate_out_valid),
      .in_ready_o(fifo_in_ready),
      .in_data_i(push_entry),
      .out_valid_o(feed_valid_o),
      .out_ready_i(feed_ready_i),
      .out_data_o(head),
      .count_o(fifo_count)
  );

  always_comb begin
    feed_beat_o.kind = head.side.kind;
    feed_beat_o.burst = burst_q;
    feed_beat_o.burst.flags.drop = head.side.drop;
    feed_beat_o.ant_odd = head.side.ant_odd;
    feed_beat_o.pre = head.side.pre;
    feed_beat_o.sym = head.side.sym;
    feed_beat_o.idx = head.side.idx;
    feed_beat_o.iq = head.iq;
  end

  assign trl_leaves = feed_valid_o && feed_ready_i && (head.side.kind == BEAT_TRL);

endmodule
