// Layered LDPC decoder for NR base graph 2. Each codeword group from the
// deinterleaver is loaded from the column pool into the APP memory, decoded
// by the layered engine until every codeword has converged or the iteration
// cap is reached, and its information hard decisions are copied into an
// output buffer. Header and trailer beats travel in order with the groups.
// With SOFT_ENTRIES above zero, groups of bursts with soft combining on pass
// their columns through the soft buffer on the way into the APP memory.
module ssn_ldpc
  import ssn_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned LLR_W = 6,
    parameter int unsigned SOFT_ENTRIES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Groups from the deinterleaver
    input  logic       deint_ldpc_valid_i,
    output logic       deint_ldpc_ready_o,
    input  ssn_group_t deint_ldpc_beat_i,

    // Column pool read and free
    output logic                             ldpc_deint_rd_valid_o,
    input  logic                             ldpc_deint_rd_ready_i,
    output logic [POOL_COL_W-1:0]            ldpc_deint_rd_col_o,
    input  logic [     LANES-1:0][LLR_W-1:0] deint_ldpc_rd_data_i,
    output logic                             ldpc_deint_free_valid_o,
    output logic [     COL_W-1:0]            ldpc_deint_free_cols_o,

    // Hard decisions to the output unit
    output logic                  ldpc_out_valid_o,
    input  logic                  ldpc_out_ready_i,
    output ssn_hard_t             ldpc_out_beat_o,
    output logic      [LANES-1:0] ldpc_out_bits_o,

    input logic [SEQ_N-1:0] ctl_kill_i,
    input logic [SEQ_N-1:0] ctl_drop_i
);

  localparam int unsigned APP_W = ssn_ldpc_pkg::app_width(LLR_W);
  localparam int unsigned SLICES = LANES / Z_MIN;
  localparam int unsigned APP_ADDR_W = $clog2(BG_COLS);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_DECODE,
    ST_COPY,
    ST_PUSH
  } state_e;

  state_e                                   state_q;
  logic                                     running_q;
  ssn_group_t                               group_q;
  logic                                     accept;
  logic                                     accept_group;
  logic                                     group_killed;
  logic       [      SEQ_N-1:0]             kill_q;
  logic                                     load_start;
  logic                                     load_drop;
  logic                                     load_done;
  logic                                     core_start;
  logic                                     core_done;
  logic       [     SLICES-1:0]             core_active;
  logic       [     SLICES-1:0]             converged_q;
  logic       [     SLICES-1:0][ITER_W-1:0] iters_q;
  logic       [     SLICES-1:0]             core_converged;
  logic       [     SLICES-1:0][ITER_W-1:0] core_iters;
  logic       [       KB_W-1:0]             copy_col_q;
  logic                                     copy_read;
  logic                                     copy_write_q;
  logic       [       KB_W-1:0]             copy_wcol_q;
  logic                                     copy_buffer_q;
  logic       [            1:0]             hd_free;
  logic                                     job_valid;
  logic                                     job_ready;
  beat_e                                    job_kind;
  ssn_burst_t                               job_burst;
  logic       [      LANES-1:0]             copy_bits;

  // Soft buffer
  logic       [      LANES-1:0][ LLR_W-1:0] arr_llr;
  logic       [      LANES-1:0][ LLR_W-1:0] app_llr;
  logic                                     soft_idle;
  logic                                     soft_combined;
  logic                                     soft_mismatch;

  // APP memory ports
  logic                                     app_re;
  logic       [ APP_ADDR_W-1:0]             app_raddr;
  logic       [LANES*APP_W-1:0]             app_rdata;
  logic                                     app_we;
  logic       [ APP_ADDR_W-1:0]             app_waddr;
  logic       [LANES*APP_W-1:0]             app_wdata;
  logic                                     core_re;
  logic       [ APP_ADDR_W-1:0]             core_raddr;
  logic                                     core_we;
  logic       [ APP_ADDR_W-1:0]             core_waddr;
  logic       [LANES*APP_W-1:0]             core_wdata;
  logic                                     load_we;
  logic       [ APP_ADDR_W-1:0]             load_waddr;
  logic       [LANES*APP_W-1:0]             load_wdata;

  // Input slice, so that the ready seen by the deinterleaver comes from a
  // flop and the beat decode below starts from registers
  logic                                     in_valid;
  logic                                     in_ready;
  ssn_group_t                               in_beat;

  ssn_skid #(
      .WIDTH($bits(ssn_group_t))
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (deint_ldpc_valid_i),
      .in_ready_o (deint_ldpc_ready_o),
      .in_data_i  (deint_ldpc_beat_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_beat)
  );

  // Input beats: header and trailer go straight to the job queue, a group
  // is taken only while the decoder is idle and frees no columns
  assign in_ready = (state_q == ST_IDLE) && job_ready && running_q && !ldpc_deint_free_valid_o &&
      soft_idle;
  assign accept = in_valid && in_ready;
  assign accept_group = accept && (in_beat.kind == BEAT_DATA);

  // Kill bits are registered on entry, and the group's own bit once more, so
  // that no 256-way select stands in front of the loader or the decoder's
  // issue logic. A kill is held until the trailer passes, so it is enough
  // that the loader acts on it one cycle late and the decoder two.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= '0;
      group_killed <= 1'b0;
    end else begin
      kill_q <= ctl_kill_i;
      group_killed <= kill_q[group_q.burst.seq];
    end
  end

  // An empty group (the stream ended before the burst's last codeword) is
  // dropped like a killed one, so it is freed at once and sends nothing
  assign load_start = accept_group;
  assign load_drop  = kill_q[in_beat.burst.seq] || (in_beat.group_cw == '0);
  assign core_start = (state_q == ST_LOAD) && load_done;

  always_comb begin
    core_active = '0;
    for (int unsigned s = 0; s < SLICES; s++) begin
      core_active[s] = s < 32'(group_q.group_cw);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      running_q <= 1'b0;
      copy_col_q <= '0;
      copy_buffer_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      case (state_q)
        ST_IDLE: begin
          if (accept_group && !load_drop) begin
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          if (load_done) begin
            state_q <= ST_DECODE;
          end
        end
        ST_DECODE: begin
          if (core_done) begin
            state_q <= group_killed ? ST_IDLE : ST_COPY;
            copy_col_q <= '0;
          end
        end
        ST_COPY: begin
          if (copy_read) begin
            copy_col_q <= copy_col_q + 1'b1;
            if (copy_col_q == group_q.burst.desc.kb - 1'b1) begin
              state_q <= ST_PUSH;
            end
          end
        end
        ST_PUSH: begin
          if (!copy_write_q && job_ready) begin
            state_q <= ST_IDLE;
            copy_buffer_q <= !copy_buffer_q;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_group) begin
      group_q <= in_beat;
    end
    if (core_done) begin
      converged_q <= core_converged;
      iters_q <= core_iters;
    end
  end

  ssn_ldpc_load #(
      .LANES(LANES),
      .LLR_W(LLR_W)
  ) u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (load_start),
      .drop_i       (load_drop),
      .first_col_i  (in_beat.first_col),
      .stored_cols_i(in_beat.stored_cols),
      .kb_i         (in_beat.burst.desc.kb),
      .layers_i     (in_beat.layers),
      .done_o       (load_done),
      .rd_valid_o   (ldpc_deint_rd_valid_o),
      .rd_ready_i   (ldpc_deint_rd_ready_i),
      .rd_col_o     (ldpc_deint_rd_col_o),
      .rd_data_i    (deint_ldpc_rd_data_i),
      .free_valid_o (ldpc_deint_free_valid_o),
      .free_cols_o  (ldpc_deint_free_cols_o),
      .arr_llr_o    (arr_llr),
      .app_llr_i    (app_llr),
      .app_we_o     (load_we),
      .app_waddr_o  (load_waddr),
      .app_wdata_o  (load_wdata)
  );

  // Soft buffer beside the loader. Drop bits are registered on entry like the
  // kill bits. The next group is taken only once the last write-backs of
  // this one have drained.
  if (SOFT_ENTRIES > 0) begin : g_soft
    logic [SEQ_N-1:0] drop_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drop_q <= '0;
      end else begin
        drop_q <= ctl_drop_i;
      end
    end

    ssn_ldpc_soft #(
        .LANES       (LANES),
        .LLR_W       (LLR_W),
        .SOFT_ENTRIES(SOFT_ENTRIES)
    ) u_soft (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .hdr_valid_i  (accept && (in_beat.kind == BEAT_HDR)),
        .hdr_soft_i   (in_beat.burst.desc.soft_mode),
        .hdr_sbuf_i   (in_beat.burst.desc.sbuf),
        .hdr_ncw_i    (in_beat.burst.desc.ncw),
        .hdr_z_i      (in_beat.burst.desc.z),
        .start_i      (load_start && !load_drop),
        .soft_i       (in_beat.burst.desc.soft_mode),
        .sbuf_i       (in_beat.burst.desc.sbuf),
        .z_i          (in_beat.burst.desc.z),
        .kb_i         (in_beat.burst.desc.kb),
        .cw_base_i    (in_beat.cw_base),
        .group_cw_i   (in_beat.group_cw),
        .stored_cols_i(in_beat.stored_cols),
        .drop_i       (drop_q[in_beat.burst.seq]),
        .kill_i       (group_killed),
        .done_i       (core_start),
        .read_i       (ldpc_deint_rd_valid_o && ldpc_deint_rd_ready_i),
        .new_llr_i    (arr_llr),
        .app_llr_o    (app_llr),
        .idle_o       (soft_idle),
        .combined_o   (soft_combined),
        .mismatch_o   (soft_mismatch)
    );
  end else begin : g_no_soft
    wire [SEQ_N-1:0] unused_drop;
    assign unused_drop = ctl_drop_i;
    assign app_llr = arr_llr;
    assign soft_idle = 1'b1;
    assign soft_combined = 1'b0;
    assign soft_mismatch = 1'b0;
  end

  ssn_ldpc_core #(
      .LANES(LANES),
      .LLR_W(LLR_W)
  ) u_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (core_start),
      .z_i        (group_q.burst.desc.z),
      .layers_i   (group_q.layers),
      .iters_i    (group_q.burst.desc.iters),
      .active_i   (core_active),
      .kill_i     (group_killed),
      .done_o     (core_done),
      .converged_o(core_converged),
      .iters_o    (core_iters),
      .app_re_o   (core_re),
      .app_raddr_o(core_raddr),
      .app_rdata_i(app_rdata),
      .app_we_o   (core_we),
      .app_waddr_o(core_waddr),
      .app_wdata_o(core_wdata)
  );

  // Copy of the information columns' hard decisions, one column per cycle
  assign copy_read = (state_q == ST_COPY) && hd_free[copy_buffer_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_write_q <= 1'b0;
    end else begin
      copy_write_q <= copy_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_read) begin
      copy_wcol_q <= copy_col_q;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < LANES; r++) begin
      copy_bits[r] = app_rdata[r*APP_W+APP_W-1];
    end
  end

  assign app_re = core_re || copy_read;
  assign app_raddr = copy_read ? APP_ADDR_W'(copy_col_q) : core_raddr;
  assign app_we = load_we || core_we;
  assign app_waddr = load_we ? load_waddr : core_waddr;
  assign app_wdata = load_we ? load_wdata : core_wdata;

  ssn_ram_1r1w #(
      .WIDTH(LANES * APP_W),
      .DEPTH(BG_COLS)
  ) u_app_ram (
      .clk_i  (clk_i),
      .re_i   (app_re),
      .raddr_i(app_raddr),
      .rdata_o(app_rdata),
      .we_i   (app_we),
      .waddr_i(app_waddr),
      .wdata_i(app_wdata)
  );

  wire [POOL_COL_W+COL_W+1:0] unused_group;
  assign unused_group = {group_q.first_col, group_q.stored_cols, group_q.wrapped, group_q.kind[0]};

  // Jobs: header and trailer on arrival, a group once its decisions are copied
  assign job_valid = (accept && (in_beat.kind != BEAT_DATA)) ||
      ((state_q == ST_PUSH) && !copy_write_q);
  assign job_kind = (state_q == ST_PUSH) ? BEAT_DATA : in_beat.kind;

  // The trailer takes the burst's soft flags
  always_comb begin
    job_burst = (state_q == ST_PUSH) ? group_q.burst : in_beat.burst;
    if ((state_q != ST_PUSH) && (in_beat.kind == BEAT_TRL)) begin
      job_burst.flags.combined = in_beat.burst.flags.combined || soft_combined;
      job_burst.flags.soft_mismatch = in_beat.burst.flags.soft_mismatch || soft_mismatch;
    end
  end

  ssn_ldpc_out #(
      .LANES(LANES)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_kind_i      (job_kind),
      .job_burst_i     (job_burst),
      .job_buffer_i    (copy_buffer_q),
      .job_group_cw_i  (group_q.group_cw),
      .job_cw_base_i   (group_q.cw_base),
      .job_last_group_i(group_q.last_group),
      .job_converged_i (converged_q),
      .job_iters_i     (iters_q),
      .hd_we_i         (copy_write_q),
      .hd_waddr_i      ({copy_buffer_q, copy_wcol_q}),
      .hd_wdata_i      (copy_bits),
      .hd_free_o       (hd_free),
      .kill_i          (kill_q),
      .out_valid_o     (ldpc_out_valid_o),
      .out_ready_i     (ldpc_out_ready_i),
      .out_beat_o      (ldpc_out_beat_o),
      .out_bits_o      (ldpc_out_bits_o)
  );

endmodule
