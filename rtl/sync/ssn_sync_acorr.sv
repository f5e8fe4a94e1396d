// Delayed autocorrelation at lag L = N/2 with running sums per antenna. Each
// sample set is written to a per-antenna buffer; r(k-L) and r(k-2L) are read
// back and four products per antenna go through one shared complex
// multiplier. Terms whose samples precede the restart are left out, so the
// sums are exact from the window's first sample on.
module ssn_sync_acorr
  import ssn_pkg::*;
  import ssn_sync_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 sample_valid_i,
    input ssn_iq_t [  NANT-1:0] sample_i,
    input logic    [TIME_W-1:0] sample_count_i,
    input logic                 restart_i,
    input nfft_e                nfft_i,

    output logic                                sums_valid_o,
    output logic        [ REL_W-1:0]            sums_rel_o,
    output logic        [TIME_W-1:0]            sums_count_o,
    output csum_t       [  NANT-1:0]            sums_p_o,
    output logic signed [  NANT-1:0][SUM_W-1:0] sums_r_o,
    output logic signed [  NANT-1:0][SUM_W-1:0] sums_e_o,

    input  logic                     fine_req_i,
    input  logic    [BUF_ADDR_W-1:0] fine_addr_i,
    output logic                     fine_gnt_o,
    output logic                     fine_rvalid_o,
    output ssn_iq_t [      NANT-1:0] fine_rdata_o
);

  localparam int unsigned LOG2_NANT = $clog2(NANT);
  localparam int unsigned INDEX_W = (NANT > 1) ? LOG2_NANT : 1;
  localparam int unsigned OPS = 4 * NANT;
  localparam int unsigned OP_W = $clog2(OPS + 1);
  localparam int unsigned STEP_W = 5;
  localparam int unsigned OP_FIRST = 2;
  localparam int unsigned OP_END = OP_FIRST + OPS;

  // Per-sample sequencer. Steps 0 and 1 read r(k-L) and r(k-2L), step 2
  // writes r(k), and the products issue from step 2 on. With four antennas the
  // last product issues in the cycle the next sample may arrive, so the
  // tail of the pipeline carries its own gates and restart flag.
  logic [STEP_W-1:0] step_q;
  logic busy_q;
  logic restart_q;
  ssn_iq_t [NANT-1:0] now_q;
  ssn_iq_t [NANT-1:0] lag1_q;
  ssn_iq_t [NANT-1:0] lag2_q;
  logic [TIME_W-1:0] count_q;
  logic [REL_W-1:0] rel_q;
  logic [BUF_ADDR_W-1:0] lag;

  assign lag = (nfft_i == NFFT_1024) ? BUF_ADDR_W'(512) : BUF_ADDR_W'(256);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      busy_q <= 1'b0;
      restart_q <= 1'b0;
      count_q <= '0;
      rel_q <= '0;
    end else begin
      if (sample_valid_i) begin
        busy_q <= 1'b1;
        step_q <= '0;
        count_q <= sample_count_i;
        restart_q <= restart_i;
        if (restart_i) begin
          rel_q <= '0;
        end else if (rel_q != '1) begin
          rel_q <= rel_q + 1'b1;
        end
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == STEP_W'(OP_END - 1)) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      now_q <= sample_i;
    end
  end

  // Buffers
  logic buf_own;
  logic [BUF_ADDR_W-1:0] buf_addr;
  ssn_iq_t [NANT-1:0] buf_rdata;
  logic fine_gnt_q;

  assign buf_own = busy_q && (step_q <= 5'd2);
  always_comb begin
    case (step_q)
      5'd0: buf_addr = count_q[BUF_ADDR_W-1:0] - lag;
      5'd1: buf_addr = count_q[BUF_ADDR_W-1:0] - (lag << 1);
      default: buf_addr = count_q[BUF_ADDR_W-1:0];
    endcase
  end
  assign fine_gnt_o = fine_req_i && !buf_own && !sample_valid_i;

  // Fine timing reads every antenna at the same address
  for (genvar a = 0; a < NANT; a++) begin : g_buf
    ssn_ram_1p #(
        .WIDTH(2 * IQ_W),
        .DEPTH(BUF_DEPTH)
    ) u_ram (
        .clk_i(clk_i),
        .en_i(buf_own || fine_gnt_o),
        .we_i(buf_own && (step_q == 5'd2)),
        .addr_i(buf_own ? buf_addr : fine_addr_i),
        .wdata_i(now_q[a]),
        .rdata_o(buf_rdata[a])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_gnt_q <= 1'b0;
    end else begin
      fine_gnt_q <= fine_gnt_o;
    end
  end
  assign fine_rvalid_o = fine_gnt_q;
  assign fine_rdata_o  = buf_rdata;

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == 5'd1) begin
      lag1_q <= buf_rdata;
    end
    if (busy_q && step_q == 5'd2) begin
      lag2_q <= buf_rdata;
    end
  end

  // Shared multiplier: op o is group o >> log2(NANT) on antenna o & (NANT - 1)
  //   group 0: r(k-L) * conj(r(k))        adds to P
  //   group 1: |r(k)|^2 and |r(k-L)|^2     adds to E and R, leaves R
  //   group 2: r(k-2L) * conj(r(k-L))     leaves P
  //   group 3: |r(k-2L)|^2                 leaves E
  typedef struct packed {
    logic [1:0]       group;
    logic [ANT_W-1:0] ant;
    logic             past_lag;
    logic             past_window;
    logic             clear;
    logic             last;
  } op_tag_t;

  logic op_valid;
  logic [OP_W-1:0] op;
  op_tag_t op_tag;
  logic [INDEX_W-1:0] op_index;
  ssn_iq_t op_u;
  ssn_iq_t op_v;

  assign op_valid = busy_q && (step_q >= STEP_W'(OP_FIRST));
  assign op = OP_W'(step_q - STEP_W'(OP_FIRST));
  assign op_tag.group = 2'(op >> LOG2_NANT);
  assign op_tag.ant = ANT_W'(op & OP_W'(NANT - 1));
  assign op_tag.past_lag = rel_q >= REL_W'(lag);
  assign op_tag.past_window = rel_q >= REL_W'(lag << 1);
  assign op_tag.clear = restart_q && (op == '0);
  assign op_tag.last = (op == OP_W'(OPS - 1));
  assign op_index = (NANT > 1) ? INDEX_W'(op_tag.ant) : '0;

  // Antenna pick by compare, so that no index can leave the arrays
  ssn_iq_t op_now;
  ssn_iq_t op_lag1;
  ssn_iq_t op_lag2;

  always_comb begin
    op_now  = '0;
    op_lag1 = '0;
    op_lag2 = '0;
    for (int a = 0; a < NANT; a++) begin
      if (32'(op_index) == a) begin
        op_now  = now_q[a];
        op_lag1 = lag1_q[a];
        op_lag2 = lag2_q[a];
      end
    end
  end

  always_comb begin
    case (op_tag.group)
      2'd0: begin
        op_u = op_lag1;
        op_v = op_now;
      end
      2'd1: begin
        op_u = op_now;
        op_v = op_lag1;
      end
      2'd2: begin
        op_u = op_lag2;
        op_v = op_lag1;
      end
      default: begin
        op_u = op_lag2;
        op_v = '0;
      end
    endcase
  end

  // Tail context of the sample whose last product is issued
  logic [ REL_W-1:0] tail_rel_q;
  logic [TIME_W-1:0] tail_count_q;
  always_ff @(posedge clk_i) begin
    if (op_valid && op_tag.last) begin
      tail_rel_q   <= rel_q;
      tail_count_q <= count_q;
    end
  end

  // Operand stage: the pick and the operand order of the four products are
  // registered, so that the multipliers start from flops
  logic sel_valid_q;
  op_tag_t sel_tag_q;
  logic signed [3:0][IQ_W-1:0] sel_a_q;
  logic signed [3:0][IQ_W-1:0] sel_b_q;
  logic power_op;

  assign power_op = op_tag.group[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
    end else begin
      sel_valid_q <= op_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid) begin
      sel_tag_q  <= op_tag;
      sel_a_q[0] <= op_u.i;
      sel_b_q[0] <= power_op ? op_u.i : op_v.i;
      sel_a_q[1] <= op_u.q;
      sel_b_q[1] <= power_op ? op_u.q : op_v.q;
      sel_a_q[2] <= power_op ? op_v.i : op_u.q;
      sel_b_q[2] <= op_v.i;
      sel_a_q[3] <= power_op ? op_v.q : op_u.i;
      sel_b_q[3] <= op_v.q;
    end
  end

  // Multiply stage, two cycles
  logic part_valid_q;
  op_tag_t part_tag_q;
  logic mul_valid_q;
  op_tag_t mul_tag_q;
  logic mul_en;
  logic [3:0][2*IQ_W-1:0] mul_product;

  assign mul_en = sel_valid_q || part_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      mul_valid_q  <= 1'b0;
    end else begin
      part_valid_q <= sel_valid_q;
      mul_valid_q  <= part_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid_q) begin
      part_tag_q <= sel_tag_q;
    end
    if (part_valid_q) begin
      mul_tag_q <= part_tag_q;
    end
  end

  for (genvar m = 0; m < 4; m++) begin : g_mul
    ssn_mul #(
        .A_W(IQ_W),
        .B_W(IQ_W)
    ) u_mul (
        .clk_i(clk_i),
        .en_i (mul_en),
        .a_i  (sel_a_q[m]),
        .b_i  (sel_b_q[m]),
        .p_o  (mul_product[m])
    );
  end

  // Combine stage: u*conj(v) = (ac + bd) + j(bc - ad); powers a^2 + b^2, c^2 + d^2.
  // We form both the sum and the difference and pick after the adders, so
  // that they start straight from the multiplier's flops.
  logic add_valid_q;
  op_tag_t add_tag_q;
  logic signed [PROD_W-1:0] add_first_q;
  logic signed [PROD_W-1:0] add_second_q;
  logic signed [PROD_W-1:0] mul_first;
  logic signed [PROD_W-1:0] mul_second_sum;
  logic signed [PROD_W-1:0] mul_second_diff;

  assign mul_first = PROD_W'($signed(mul_product[0])) + PROD_W'($signed(mul_product[1]));
  assign mul_second_sum = PROD_W'($signed(mul_product[2])) + PROD_W'($signed(mul_product[3]));
  assign mul_second_diff = PROD_W'($signed(mul_product[2])) - PROD_W'($signed(mul_product[3]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_valid_q <= 1'b0;
    end else begin
      add_valid_q <= mul_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid_q) begin
      add_tag_q <= mul_tag_q;
      add_first_q <= mul_first;
      add_second_q <= mul_tag_q.group[0] ? mul_second_sum : mul_second_diff;
    end
  end

  // Signed, gated increments, so that each running sum takes one two-input add
  localparam int unsigned DELTA_W = PROD_W + 1;
  logic dl_valid_q;
  logic dl_clear_q;
  logic dl_last_q;
  logic [INDEX_W-1:0] dl_ant_q;
  logic signed [DELTA_W-1:0] dl_p_re_q;
  logic signed [DELTA_W-1:0] dl_p_im_q;
  logic signed [DELTA_W-1:0] dl_r_q;
  logic signed [DELTA_W-1:0] dl_e_q;
  logic signed [DELTA_W-1:0] first_ext;
  logic signed [DELTA_W-1:0] second_ext;

  assign first_ext  = DELTA_W'(add_first_q);
  assign second_ext = DELTA_W'(add_second_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dl_valid_q <= 1'b0;
    end else begin
      dl_valid_q <= add_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (add_valid_q) begin
      dl_clear_q <= add_tag_q.clear;
      dl_last_q <= add_tag_q.last;
      dl_ant_q <= (NANT > 1) ? INDEX_W'(add_tag_q.ant) : '0;
      dl_p_re_q <= '0;
      dl_p_im_q <= '0;
      dl_r_q <= '0;
      dl_e_q <= '0;
      case (add_tag_q.group)
        2'd0: begin
          if (add_tag_q.past_lag) begin
            dl_p_re_q <= first_ext;
            dl_p_im_q <= second_ext;
          end
        end
        2'd1: begin
          dl_e_q <= first_ext;
          dl_r_q <= (add_tag_q.past_lag ? first_ext : '0) -
              (add_tag_q.past_window ? second_ext : '0);
        end
        2'd2: begin
          if (add_tag_q.past_window) begin
            dl_p_re_q <= -first_ext;
            dl_p_im_q <= -second_ext;
          end
        end
        default: begin
          if (add_tag_q.past_window) begin
            dl_e_q <= -first_ext;
          end
        end
      endcase
    end
  end

  // Accumulate stage
  csum_t [NANT-1:0] p_q;
  logic signed [NANT-1:0][SUM_W-1:0] r_q;
  logic signed [NANT-1:0][SUM_W-1:0] e_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_q <= '0;
      r_q <= '0;
      e_q <= '0;
    end else if (dl_valid_q) begin
      if (dl_clear_q) begin
        p_q <= '0;
        r_q <= '0;
        e_q <= '0;
      end else begin
        for (int a = 0; a < NANT; a++) begin
          if (32'(dl_ant_q) == a) begin
            p_q[a].re <= p_q[a].re + SUM_W'(dl_p_re_q);
            p_q[a].im <= p_q[a].im + SUM_W'(dl_p_im_q);
            r_q[a] <= r_q[a] + SUM_W'(dl_r_q);
            e_q[a] <= e_q[a] + SUM_W'(dl_e_q);
          end
        end
      end
    end
  end

  // Snapshot in the cycle after the last accumulation of a sample
  logic snap_q;
  logic sums_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= 1'b0;
      sums_valid_q <= 1'b0;
    end else begin
      snap_q <= dl_valid_q && dl_last_q;
      sums_valid_q <= snap_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snap_q) begin
      sums_p_o <= p_q;
      sums_r_o <= r_q;
      sums_e_o <= e_q;
      sums_rel_o <= tail_rel_q;
      sums_count_o <= tail_count_q;
    end
  end
  assign sums_valid_o = sums_valid_q;

endmodule
