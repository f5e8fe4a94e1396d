// Coefficient bank state: valid bit, set number, lookahead and the number of
// bursts bound to each of the two banks. A window opening binds after a commit
// in the same cycle, and a window write to a bank that is bound, or that a
// window opening binds in the same cycle, is refused. A release in the same
// cycle as a write or commit still counts as bound. Bind requests and
// releases are registered on entry, and the answer leaves from a register,
// BIND_LAT cycles after the request.
module ssn_ctl_coef
  import ssn_pkg::*;
  import ssn_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                   regs_coef_bank_i,
    input  logic                   regs_coef_write_i,
    input  logic [COEF_ADDR_W-1:0] regs_coef_addr_i,
    input  logic [           31:0] regs_coef_data_i,
    output logic                   coef_regs_write_refused_o,
    input  logic                   regs_coef_commit_i,
    input  logic [      SET_W-1:0] regs_coef_commit_set_i,
    input  logic [            1:0] regs_coef_commit_lookahead_i,
    output logic                   coef_regs_commit_refused_o,
    output logic [           15:0] coef_regs_status_o,

    input  logic             sync_ctl_bind_valid_i,
    input  logic [SET_W-1:0] sync_ctl_bind_set_i,
    output logic             ctl_sync_bind_ok_o,
    output logic             ctl_sync_bind_bank_o,

    input logic chest_ctl_release_valid_i,
    input logic chest_ctl_release_bank_i,

    output logic                        ctl_chest_coef_we_o,
    output logic                        ctl_chest_coef_bank_o,
    output logic [COEF_ADDR_W-1:0]      ctl_chest_coef_addr_o,
    output logic [           31:0]      ctl_chest_coef_data_o,
    output logic [      BANKS-1:0][1:0] ctl_chest_lookahead_o
);

  logic [BANKS-1:0] valid_q;
  logic [BANKS-1:0][SET_W-1:0] set_q;
  logic [BANKS-1:0][1:0] lookahead_q;
  logic [BANKS-1:0][COUNT_W-1:0] bound_q;
  logic [BANKS-1:0] bound;

  logic commit;
  logic [BANKS-1:0] valid_committed;
  logic [BANKS-1:0][SET_W-1:0] set_committed;
  logic [BANKS-1:0] match;
  logic binding;
  logic binding_bank;
  logic write;

  logic we_q;
  logic bank_q;
  logic [COEF_ADDR_W-1:0] addr_q;
  logic [31:0] data_q;

  logic [BANKS-1:0] bank_bind;
  logic [BANKS-1:0] bank_release;

  // Input stage
  logic bind_req_q;
  logic [SET_W-1:0] bind_set_q;
  logic release_valid_q;
  logic release_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_req_q <= 1'b0;
      bind_set_q <= '0;
      release_valid_q <= 1'b0;
      release_bank_q <= 1'b0;
    end else begin
      bind_req_q <= sync_ctl_bind_valid_i;
      release_valid_q <= chest_ctl_release_valid_i;
      if (sync_ctl_bind_valid_i) begin
        bind_set_q <= sync_ctl_bind_set_i;
      end
      if (chest_ctl_release_valid_i) begin
        release_bank_q <= chest_ctl_release_bank_i;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bound
    assign bound[b] = (bound_q[b] != '0);
    assign bank_bind[b] = binding && (binding_bank == b[0]);
    assign bank_release[b] = release_valid_q && (release_bank_q == b[0]);
  end

  // Commit first
  assign commit = regs_coef_commit_i && !bound[regs_coef_bank_i];
  assign coef_regs_commit_refused_o = regs_coef_commit_i && bound[regs_coef_bank_i];

  always_comb begin
    valid_committed = valid_q;
    set_committed   = set_q;
    if (commit) begin
      valid_committed[regs_coef_bank_i] = 1'b1;
      set_committed[regs_coef_bank_i]   = regs_coef_commit_set_i;
      if (set_q[!regs_coef_bank_i] == regs_coef_commit_set_i) begin
        valid_committed[!regs_coef_bank_i] = 1'b0;
      end
    end
  end

  // Then the binding
  for (genvar b = 0; b < BANKS; b++) begin : g_match
    assign match[b] = valid_committed[b] && (set_committed[b] == bind_set_q);
  end

  assign binding = bind_req_q && (match != '0);
  assign binding_bank = match[1];

  // Answer to sync
  logic bind_ok_q;
  logic bind_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_ok_q   <= 1'b0;
      bind_bank_q <= 1'b0;
    end else begin
      bind_ok_q   <= binding;
      bind_bank_q <= binding_bank;
    end
  end

  assign ctl_sync_bind_ok_o = bind_ok_q;
  assign ctl_sync_bind_bank_o = bind_bank_q;

  // Window writes lose to a binding of their bank
  assign write = regs_coef_write_i && !bound[regs_coef_bank_i] &&
      !(binding && (binding_bank == regs_coef_bank_i));
  assign coef_regs_write_refused_o = regs_coef_write_i && !write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      set_q       <= '0;
      lookahead_q <= '0;
      bound_q     <= '0;
    end else begin
      valid_q <= valid_committed;
      set_q   <= set_committed;
      if (commit) begin
        lookahead_q[regs_coef_bank_i] <= regs_coef_commit_lookahead_i;
      end
      if (write) begin
        valid_q[regs_coef_bank_i] <= 1'b0;
      end
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (bank_bind[b] && !bank_release[b]) begin
          bound_q[b] <= bound_q[b] + 1'b1;
        end else if (!bank_bind[b] && bank_release[b]) begin
          bound_q[b] <= bound_q[b] - 1'b1;
        end
      end
    end
  end

  // Registered write port towards the estimator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_q <= 1'b0;
    end else begin
      we_q <= write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      bank_q <= regs_coef_bank_i;
      addr_q <= regs_coef_addr_i;
      data_q <= regs_coef_data_i;
    end
  end

  assign ctl_chest_coef_we_o   = we_q;
  assign ctl_chest_coef_bank_o = bank_q;
  assign ctl_chest_coef_addr_o = addr_q;
  assign ctl_chest_coef_data_o = data_q;
  assign ctl_chest_lookahead_o = lookahead_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_status
    assign coef_regs_status_o[8*b+:8] = {lookahead_q[b], set_q[b], bound[b], valid_q[b]};
  end

endmodule
