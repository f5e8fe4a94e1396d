// Proof harness: coefficient bank binding of the control unit
module ssn_ctl_coef_formal
  import ssn_pkg::*;
  import ssn_ctl_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   bank_i,
    input logic                   write_i,
    input logic [COEF_ADDR_W-1:0] addr_i,
    input logic [           31:0] data_i,
    input logic                   commit_i,
    input logic [      SET_W-1:0] commit_set_i,
    input logic [            1:0] commit_lookahead_i,
    input logic                   bind_valid_i,
    input logic [      SET_W-1:0] bind_set_i,
    input logic                   release_valid_i,
    input logic                   release_bank_i
);

  localparam int unsigned HOLD_W = $clog2(DESC_DEPTH + 1);

  logic                        write_refused;
  logic                        commit_refused;
  logic [           15:0]      status;
  logic                        bind_ok;
  logic                        bind_bank;
  logic                        chest_we;
  logic                        chest_bank;
  logic [COEF_ADDR_W-1:0]      chest_addr;
  logic [           31:0]      chest_data;
  logic [      BANKS-1:0][1:0] chest_lookahead;

  ssn_ctl_coef u_dut (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .regs_coef_bank_i            (bank_i),
      .regs_coef_write_i           (write_i),
      .regs_coef_addr_i            (addr_i),
      .regs_coef_data_i            (data_i),
      .coef_regs_write_refused_o   (write_refused),
      .regs_coef_commit_i          (commit_i),
      .regs_coef_commit_set_i      (commit_set_i),
      .regs_coef_commit_lookahead_i(commit_lookahead_i),
      .coef_regs_commit_refused_o  (commit_refused),
      .coef_regs_status_o          (status),
      .sync_ctl_bind_valid_i       (bind_valid_i),
      .sync_ctl_bind_set_i         (bind_set_i),
      .ctl_sync_bind_ok_o          (bind_ok),
      .ctl_sync_bind_bank_o        (bind_bank),
      .chest_ctl_release_valid_i   (release_valid_i),
      .chest_ctl_release_bank_i    (release_bank_i),
      .ctl_chest_coef_we_o         (chest_we),
      .ctl_chest_coef_bank_o       (chest_bank),
      .ctl_chest_coef_addr_o       (chest_addr),
      .ctl_chest_coef_data_o       (chest_data),
      .ctl_chest_lookahead_o       (chest_lookahead)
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

  // Reference banks
  logic [BANKS-1:0] valid_q;
  logic [BANKS-1:0][SET_W-1:0] set_q;
  logic [BANKS-1:0][1:0] lookahead_q;
  logic [BANKS-1:0][HOLD_W-1:0] holders_q;
  logic [BANKS-1:0] bound;

  for (genvar b = 0; b < BANKS; b++) begin : g_bound
    assign bound[b] = (holders_q[b] != '0);
  end

  // The unit takes bind requests and releases one cycle after its ports
  logic bind_req_q;
  logic [SET_W-1:0] bind_set_q;
  logic release_q;
  logic release_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_req_q     <= 1'b0;
      bind_set_q     <= '0;
      release_q      <= 1'b0;
      release_bank_q <= 1'b0;
    end else begin
      bind_req_q     <= bind_valid_i;
      bind_set_q     <= bind_set_i;
      release_q      <= release_valid_i;
      release_bank_q <= release_bank_i;
    end
  end

  // Environment: one register access per cycle, releases only of a held
  // bank, never more holders than bursts outstanding
  always_comb begin
    if (rst_ni) begin
      assume (!(write_i && commit_i));
      if (release_q) assume (bound[release_bank_q]);
      if (bind_req_q) assume (32'(holders_q[0]) + 32'(holders_q[1]) < DESC_DEPTH);
    end
  end

  // Commit first, against the holders before this cycle
  logic commit_ok;
  logic [BANKS-1:0] valid_after_commit;
  logic [BANKS-1:0][SET_W-1:0] set_after_commit;

  assign commit_ok = commit_i && !bound[bank_i];

  always_comb begin
    valid_after_commit = valid_q;
    set_after_commit   = set_q;
    if (commit_ok) begin
      valid_after_commit[bank_i] = 1'b1;
      set_after_commit[bank_i]   = commit_set_i;
      if (set_q[!bank_i] == commit_set_i) valid_after_commit[!bank_i] = 1'b0;
    end
  end

  // Then the window opening
  logic ref_bind_ok;
  logic ref_bind_bank;

  always_comb begin
    ref_bind_ok   = 1'b0;
    ref_bind_bank = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (bind_req_q && valid_after_commit[b] && set_after_commit[b] == bind_set_q) begin
        ref_bind_ok   = 1'b1;
        ref_bind_bank = 1'(b);
      end
    end
  end

  // Then the window write
  logic write_ok;
  assign write_ok = write_i && !bound[bank_i] && !(ref_bind_ok && ref_bind_bank == bank_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      set_q       <= '0;
      lookahead_q <= '0;
      holders_q   <= '0;
    end else begin
      valid_q <= valid_after_commit;
      set_q   <= set_after_commit;
      if (commit_ok) lookahead_q[bank_i] <= commit_lookahead_i;
      if (write_ok) valid_q[bank_i] <= 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        holders_q[b] <= holders_q[b] + HOLD_W'(ref_bind_ok && ref_bind_bank == 1'(b)) -
            HOLD_W'(release_q && release_bank_q == 1'(b));
      end
    end
  end

  // Accepted write of the last cycle
  logic write_ok_q;
  logic write_bank_q;
  logic [COEF_ADDR_W-1:0] write_addr_q;
  logic [31:0] write_data_q;
  logic [BANKS-1:0] bound_q;
  logic bind_same_bank_q;
  logic write_req_q;
  logic [15:0] status_q;
  logic ref_bind_ok_q;
  logic ref_bind_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ok_q       <= 1'b0;
      write_req_q      <= 1'b0;
      write_bank_q     <= 1'b0;
      write_addr_q     <= '0;
      write_data_q     <= '0;
      bound_q          <= '0;
      bind_same_bank_q <= 1'b0;
      status_q         <= '0;
      ref_bind_ok_q    <= 1'b0;
      ref_bind_bank_q  <= 1'b0;
    end else begin
      write_ok_q       <= write_ok;
      write_req_q      <= write_i;
      write_bank_q     <= bank_i;
      write_addr_q     <= addr_i;
      write_data_q     <= data_i;
      bound_q          <= bound;
      bind_same_bank_q <= ref_bind_ok && ref_bind_bank == bank_i;
      status_q         <= status;
      ref_bind_ok_q    <= ref_bind_ok;
      ref_bind_bank_q  <= ref_bind_bank;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // bank state follows the reference
      for (int b = 0; b < BANKS; b++) begin
        assert (status[8*b+:8] == {lookahead_q[b], set_q[b], bound[b], valid_q[b]});
        assert (chest_lookahead[b] == lookahead_q[b]);
      end

      // a bound bank is never written or committed
      assert (write_refused == (write_i && !write_ok));
      assert (commit_refused == (commit_i && bound[bank_i]));
      assert (chest_we == write_ok_q);
      assert (!chest_we || (!bound_q[chest_bank] && !bind_same_bank_q));
      assert (!chest_we || (chest_bank == write_bank_q && chest_addr == write_addr_q &&
                            chest_data == write_data_q));

      // a write that meets the binding of its bank changes nothing
      if (write_req_q && bind_same_bank_q) begin
        assert (!chest_we);
        assert (status[8*write_bank_q] == status_q[8*write_bank_q]);
      end

      // a window opening sees the commit of its cycle, and is answered from
      // a register in the next
      assert (bind_ok == ref_bind_ok_q);
      assert (!bind_ok || bind_bank == ref_bind_bank_q);

      // one valid bank per set
      assert (!(status[0] && status[8] && status[5:2] == status[13:10]));
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (write_i && !bound[bank_i] && ref_bind_ok && ref_bind_bank == bank_i);
      cover (commit_ok && ref_bind_ok && ref_bind_bank == bank_i && set_q[bank_i] != commit_set_i);
      cover (commit_i && bound[bank_i] && release_q && release_bank_q == bank_i &&
             holders_q[bank_i] == HOLD_W'(1));
      cover (holders_q[0] == HOLD_W'(2) && holders_q[1] == HOLD_W'(2));
    end
  end

endmodule
