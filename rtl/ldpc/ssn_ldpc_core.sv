// Layered decoding engine. The read side walks the edge table one circulant
// per cycle, rotates each APP column into check-row order and runs the min
// search; once a layer's last edge is searched, the write side replays its Q
// values, adds the new check messages, rotates back and writes the APP memory.
// A scoreboard holds a read of a column until its write has landed, and a
// hold counter keeps the write sides of consecutive layers apart.
module ssn_ldpc_core
  import ssn_pkg::*;
  import ssn_ldpc_table_pkg::*;
  import ssn_ldpc_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned LLR_W = 6,
    localparam int unsigned APP_W = app_width(LLR_W),
    localparam int unsigned SLICES = LANES / Z_MIN,
    localparam int unsigned APP_ADDR_W = $clog2(BG_COLS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Group control
    input  logic                            start_i,
    input  lift_e                           z_i,
    input  logic  [LAYER_W-1:0]             layers_i,
    input  logic  [ ITER_W-1:0]             iters_i,
    input  logic  [ SLICES-1:0]             active_i,
    input  logic                            kill_i,
    output logic                            done_o,
    output logic  [ SLICES-1:0]             converged_o,
    output logic  [ SLICES-1:0][ITER_W-1:0] iters_o,

    // APP memory
    output logic                   app_re_o,
    output logic [ APP_ADDR_W-1:0] app_raddr_o,
    input  logic [LANES*APP_W-1:0] app_rdata_i,
    output logic                   app_we_o,
    output logic [ APP_ADDR_W-1:0] app_waddr_o,
    output logic [LANES*APP_W-1:0] app_wdata_o
);

  localparam int unsigned POS_W = 4;
  localparam int unsigned SHIFT_W = 9;
  localparam int unsigned PTR_W = $clog2(EDGES);
  localparam int unsigned CHECK_W = MAX_DEGREE + 1 + POS_W + 2 * dec_width(LLR_W);
  localparam int unsigned CHECK_ADDR_W = $clog2(BG_LAYERS);
  localparam int unsigned CHECK_BANK_LANES = 96;
  localparam int unsigned CHECK_BANKS = LANES / CHECK_BANK_LANES;
  localparam int unsigned Q_DEPTH = 32;
  localparam int unsigned Q_ADDR_W = $clog2(Q_DEPTH);
  localparam int unsigned HOLD_W = 4;
  // Extra cycles after an iteration's last layer, so that the first write of
  // the next iteration sees the convergence decision of this one
  localparam logic [HOLD_W-1:0] ITER_EXTRA = HOLD_W'(2);

  typedef struct packed {
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
    logic [POS_W-1:0]   pos;
    logic               last;
    logic               iter_last;
  } side_t;

  typedef struct packed {
    side_t                       side;
    logic [LANES-1:0][APP_W-1:0] q;
    logic [LANES-1:0][APP_W-1:0] app;
  } qword_t;

  typedef struct packed {
    side_t              side;
    logic               first_iter;
    logic [LAYER_W-1:0] layer;
  } stage_t;

  // Issue state
  logic running_q;
  logic active_q;
  logic [PTR_W-1:0] ptr_q;
  logic [PTR_W-1:0] ptr_next;
  edge_t edge_q;
  logic [LAYER_W-1:0] layer_q;
  logic [ITER_W-1:0] iter_q;
  logic [HOLD_W-1:0] hold_q;
  logic [BG_COLS-1:0] pending_q;
  logic [2**COL_W-1:0] pending_wide;
  logic [LAYER_W-1:0] layers_q;
  logic [ITER_W-1:0] iter_cap_q;
  lift_e z_q;
  logic issue;
  logic layer_end;
  logic iter_end;
  logic stop;
  logic [SHIFT_W-1:0] edge_shift;

  // Read pipeline
  logic rd1_valid_q;
  logic rd2_valid_q;
  logic rd4_valid_q;
  stage_t rd1_q;
  stage_t rd2_q;
  stage_t rd3_q;
  stage_t rd4_q;
  logic rd3_valid;
  logic [LANES*APP_W-1:0] rot_fwd_data;

  // Check memory
  logic check_re;
  logic [CHECK_ADDR_W-1:0] check_raddr;
  logic [LANES*CHECK_W-1:0] check_rdata;
  logic check_we_q;
  logic [CHECK_ADDR_W-1:0] check_waddr_q;
  logic [LANES*CHECK_W-1:0] check_wdata;

  // Q memory
  qword_t qram_wdata;
  qword_t qram_rdata;
  logic [Q_ADDR_W-1:0] qw_ptr_q;
  logic [Q_ADDR_W-1:0] qr_ptr_q;
  logic [POS_W-1:0] wr_left_q;
  logic wr_start;
  logic wr_issue;

  // Write pipeline
  logic wr1_valid_q;
  logic [CHECK_BANKS-1:0][POS_W-1:0] wr1_pos_q;
  logic wr2_valid_q;
  logic wr3_valid_q;
  side_t wr2_side_q;
  logic [COL_W-1:0] wr3_col_q;
  logic [COL_W-1:0] wr4_col_q;
  logic [SHIFT_W-1:0] wr1_inverse;
  logic [SHIFT_W-1:0] wr2_inverse_q;
  logic [LANES-1:0] lane_frozen;
  logic [LANES*APP_W-1:0] wr2_app;
  logic [LANES-1:0] wr2_hard_new;
  logic [LANES-1:0] wr2_hard_old;
  logic rot_back_valid;
  logic [LANES*APP_W-1:0] rot_back_data;

  // Convergence
  logic [SLICES-1:0] frozen;
  logic all_frozen;
  logic conv_busy;
  logic busy;

  // Edge issue
  assign stop = kill_i || all_frozen;
  assign pending_wide = {{(2 ** COL_W - BG_COLS) {1'b0}}, pending_q};
  assign issue = active_q && !stop && !pending_wide[edge_q.col] && (!edge_q.last || (hold_q == '0));
  assign layer_end = edge_q.last;
  assign iter_end = edge_q.last && (layer_q == layers_q - 1'b1);

  always_comb begin
    unique case (z_q)
      LIFT_48:  edge_shift = SHIFT_W'(edge_q.shift_48);
      LIFT_96:  edge_shift = SHIFT_W'(edge_q.shift_96);
      LIFT_192: edge_shift = SHIFT_W'(edge_q.shift_192);
      LIFT_384: edge_shift = edge_q.shift_384;
    endcase
  end

  always_comb begin
    ptr_next = ptr_q;
    if (start_i || (issue && iter_end)) begin
      ptr_next = '0;
    end else if (issue) begin
      ptr_next = ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      active_q <= 1'b0;
      ptr_q <= '0;
      edge_q <= '0;
      layer_q <= '0;
      iter_q <= '0;
      hold_q <= '0;
      pending_q <= '0;
      layers_q <= '0;
      iter_cap_q <= '0;
      z_q <= LIFT_48;
    end else begin
      ptr_q  <= ptr_next;
      edge_q <= EDGE_ROM[ptr_next];
      if (start_i) begin
        running_q <= 1'b1;
        active_q <= 1'b1;
        layer_q <= '0;
        iter_q <= ITER_W'(1'b1);
        hold_q <= '0;
        pending_q <= '0;
        layers_q <= layers_i;
        iter_cap_q <= iters_i;
        z_q <= z_i;
      end else begin
        if (done_o) begin
          running_q <= 1'b0;
        end
        if (issue && layer_end) begin
          hold_q <= edge_q.pos + (iter_end ? ITER_EXTRA : '0);
        end else if (hold_q != '0) begin
          hold_q <= hold_q - 1'b1;
        end
        if (issue && iter_end) begin
          layer_q <= '0;
          iter_q  <= iter_q + 1'b1;
          if (iter_q == iter_cap_q) begin
            active_q <= 1'b0;
          end
        end else if (issue && layer_end) begin
          layer_q <= layer_q + 1'b1;
        end
        if (active_q && stop) begin
          active_q <= 1'b0;
        end
        for (int unsigned c = 0; c < BG_COLS; c++) begin
          if (issue && (edge_q.col == COL_W'(c))) begin
            pending_q[c] <= 1'b1;
          end else if (app_we_o && (app_waddr_o == APP_ADDR_W'(c))) begin
            pending_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  assign app_re_o = issue;
  assign app_raddr_o = edge_q.col;
  assign check_re = issue && (edge_q.pos == '0);
  assign check_raddr = layer_q;

  // Read pipeline control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd1_valid_q <= 1'b0;
      rd2_valid_q <= 1'b0;
      rd4_valid_q <= 1'b0;
      check_we_q  <= 1'b0;
    end else begin
      rd1_valid_q <= issue;
      rd2_valid_q <= rd1_valid_q;
      rd4_valid_q <= rd3_valid;
      check_we_q  <= rd4_valid_q && rd4_q.side.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      rd1_q.side.col <= edge_q.col;
      rd1_q.side.shift <= edge_shift;
      rd1_q.side.pos <= edge_q.pos;
      rd1_q.side.last <= edge_q.last;
      rd1_q.side.iter_last <= layer_q == layers_q - 1'b1;
      rd1_q.first_iter <= iter_q == ITER_W'(1'b1);
      rd1_q.layer <= layer_q;
    end
    if (rd1_valid_q) begin
      rd2_q <= rd1_q;
    end
    if (rd2_valid_q) begin
      rd3_q <= rd2_q;
    end
    if (rd3_valid) begin
      rd4_q <= rd3_q;
    end
    if (rd4_valid_q && rd4_q.side.last) begin
      check_waddr_q <= rd4_q.layer;
    end
  end

  ssn_ldpc_rotate #(
      .LANES(LANES),
      .WIDTH(APP_W)
  ) u_rotate_fwd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rd1_valid_q),
      .z_i    (z_q),
      .shift_i(rd1_q.side.shift),
      .data_i (app_rdata_i),
      .valid_o(rd3_valid),
      .data_o (rot_fwd_data)
  );

  // Per-lane check node arithmetic
  for (genvar r = 0; r < LANES; r++) begin : g_lane
    ssn_ldpc_cnu #(
        .LLR_W(LLR_W)
    ) u_cnu (
        .clk_i           (clk_i),
        .old_load_i      (rd1_valid_q && (rd1_q.side.pos == '0)),
        .old_word_i      (check_rdata[r*CHECK_W+:CHECK_W]),
        .rd2_valid_i     (rd2_valid_q),
        .rd2_pos_i       (rd2_q.side.pos),
        .rd2_first_iter_i(rd2_q.first_iter),
        .rd3_valid_i     (rd3_valid),
        .rd3_app_i       (rot_fwd_data[r*APP_W+:APP_W]),
        .rd4_valid_i     (rd4_valid_q),
        .rd4_first_i     (rd4_q.side.pos == '0),
        .rd4_last_i      (rd4_q.side.last),
        .rd4_pos_i       (rd4_q.side.pos),
        .rd4_q_o         (qram_wdata.q[r]),
        .rd4_app_o       (qram_wdata.app[r]),
        .new_word_o      (check_wdata[r*CHECK_W+:CHECK_W]),
        .wr1_valid_i     (wr1_valid_q),
        .wr1_pos_i       (wr1_pos_q[r/CHECK_BANK_LANES]),
        .wr1_frozen_i    (lane_frozen[r]),
        .wr1_q_i         (qram_rdata.q[r]),
        .wr1_app_i       (qram_rdata.app[r]),
        .wr2_app_o       (wr2_app[r*APP_W+:APP_W]),
        .wr2_hard_new_o  (wr2_hard_new[r]),
        .wr2_hard_old_o  (wr2_hard_old[r])
    );
  end

  assign qram_wdata.side = rd4_q.side;

  // Check memory in banks of 96 lanes to keep each RAM narrow
  for (genvar k = 0; k < CHECK_BANKS; k++) begin : g_check_bank
    ssn_ram_1r1w #(
        .WIDTH(CHECK_BANK_LANES * CHECK_W),
        .DEPTH(BG_LAYERS)
    ) u_check_ram (
        .clk_i  (clk_i),
        .re_i   (check_re),
        .raddr_i(check_raddr),
        .rdata_o(check_rdata[k*CHECK_BANK_LANES*CHECK_W+:CHECK_BANK_LANES*CHECK_W]),
        .we_i   (check_we_q),
        .waddr_i(check_waddr_q),
        .wdata_i(check_wdata[k*CHECK_BANK_LANES*CHECK_W+:CHECK_BANK_LANES*CHECK_W])
    );
  end

  ssn_ram_1r1w #(
      .WIDTH($bits(qword_t)),
      .DEPTH(Q_DEPTH)
  ) u_q_ram (
      .clk_i  (clk_i),
      .re_i   (wr_issue),
      .raddr_i(qr_ptr_q),
      .rdata_o(qram_rdata),
      .we_i   (rd4_valid_q),
      .waddr_i(qw_ptr_q),
      .wdata_i(qram_wdata)
  );

  // Write side: replays a layer's edges once its min search has finished.
  // The edges come back in their read order, so the position of each is
  // counted here. One copy per 96 lanes feeds the lanes' compares, which
  // are too many loads for the Q memory's output pin.
  assign wr_start = rd4_valid_q && rd4_q.side.last;
  assign wr_issue = wr_start || (wr_left_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qw_ptr_q <= '0;
      qr_ptr_q <= '0;
      wr_left_q <= '0;
      wr1_valid_q <= 1'b0;
      wr2_valid_q <= 1'b0;
      wr3_valid_q <= 1'b0;
    end else begin
      if (start_i) begin
        qw_ptr_q <= '0;
        qr_ptr_q <= '0;
      end else begin
        if (rd4_valid_q) begin
          qw_ptr_q <= qw_ptr_q + 1'b1;
        end
        if (wr_issue) begin
          qr_ptr_q <= qr_ptr_q + 1'b1;
        end
      end
      if (wr_start) begin
        wr_left_q <= rd4_q.side.pos;
      end else if (wr_left_q != '0) begin
        wr_left_q <= wr_left_q - 1'b1;
      end
      wr1_valid_q <= wr_issue;
      wr2_valid_q <= wr1_valid_q;
      wr3_valid_q <= wr2_valid_q;
    end
  end

  // Lanes of a frozen slice write their old values back
  always_comb begin
    for (int unsigned r = 0; r < LANES; r++) begin
      unique case (z_q)
        LIFT_48:  lane_frozen[r] = frozen[r/Z_MIN];
        LIFT_96:  lane_frozen[r] = frozen[r/(2*Z_MIN)];
        LIFT_192: lane_frozen[r] = frozen[r/(4*Z_MIN)];
        LIFT_384: lane_frozen[r] = frozen[r/(8*Z_MIN)];
      endcase
    end
  end

  always_comb begin
    wr1_inverse = '0;
    if (qram_rdata.side.shift != '0) begin
      wr1_inverse = SHIFT_W'(lift_size(z_q)) - qram_rdata.side.shift;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_issue) begin
      for (int unsigned k = 0; k < CHECK_BANKS; k++) begin
        wr1_pos_q[k] <= wr_start ? '0 : wr1_pos_q[k] + 1'b1;
      end
    end
    if (wr1_valid_q) begin
      wr2_side_q <= qram_rdata.side;
      wr2_inverse_q <= wr1_inverse;
    end
    if (wr2_valid_q) begin
      wr3_col_q <= wr2_side_q.col;
    end
    if (wr3_valid_q) begin
      wr4_col_q <= wr3_col_q;
    end
  end

  ssn_ldpc_rotate #(
      .LANES(LANES),
      .WIDTH(APP_W)
  ) u_rotate_back (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(wr2_valid_q),
      .z_i    (z_q),
      .shift_i(wr2_inverse_q),
      .data_i (wr2_app),
      .valid_o(rot_back_valid),
      .data_o (rot_back_data)
  );

  assign app_we_o = rot_back_valid;
  assign app_waddr_o = wr4_col_q;
  assign app_wdata_o = rot_back_data;

  ssn_ldpc_conv #(
      .LANES(LANES)
  ) u_conv (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .z_i         (z_i),
      .iters_i     (iters_i),
      .active_i    (active_i),
      .valid_i     (wr2_valid_q),
      .first_i     (wr2_side_q.pos == '0),
      .last_i      (wr2_side_q.last),
      .iter_last_i (wr2_side_q.iter_last),
      .hard_new_i  (wr2_hard_new),
      .hard_old_i  (wr2_hard_old),
      .frozen_o    (frozen),
      .all_frozen_o(all_frozen),
      .converged_o (converged_o),
      .iters_o     (iters_o),
      .busy_o      (conv_busy)
  );

  wire unused_first_iter;
  assign unused_first_iter = rd4_q.first_iter;
  wire [SHIFT_W-1:0] unused_wr2_shift;
  assign unused_wr2_shift = wr2_side_q.shift;

  // Done once nothing is left in flight
  assign busy = active_q || rd1_valid_q || rd2_valid_q || rd3_valid || rd4_valid_q ||
      check_we_q || (wr_left_q != '0) || wr1_valid_q || wr2_valid_q || wr3_valid_q ||
      rot_back_valid || conv_busy;
  assign done_o = running_q && !start_i && !busy;

endmodule
