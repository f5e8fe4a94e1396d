// Pipeline slot bookkeeping against the ownership model, for ssn_fft_chk
/* verilator lint_off UNUSEDSIGNAL */
module ssn_fft_ring_sva
  import ssn_pkg::*;
  import ssn_fft_pkg::*;
#(
    parameter int unsigned P = 1
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [          P-1:0]                  pipe_take_valid,
    input logic [          P-1:0][RING_SLOT_W-1:0] pipe_take_slot,
    input logic [          P-1:0]                  pipe_self_release,
    input logic [          P-1:0]                  pipe_handover_valid,
    input logic [          P-1:0]                  pipe_release_valid,
    input logic [RING_SLOT_W-1:0]                  pipe_release_slot,
    input logic [          P-1:0][ RING_SLOTS-1:0] pipe_busy,
    input logic [          P-1:0]                  pipe_read_en,
    input logic [          P-1:0][RING_SLOT_W-1:0] pipe_ring_slot,
    input logic                                    eq_fft_ring_free_valid_i,
    input logic [RING_SLOT_W-1:0]                  eq_fft_ring_free_slot_i
);

  // Held by the pipeline from its take, by the equalizer from the handover
  logic [P-1:0][RING_SLOTS-1:0] fill_q;
  logic [P-1:0][RING_SLOTS-1:0] eq_q;

  for (genvar p = 0; p < P; p++) begin : g_pipe
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q[p] <= '0;
        eq_q[p]   <= '0;
      end else begin
        for (int s = 0; s < RING_SLOTS; s++) begin
          if (pipe_take_valid[p] && pipe_take_slot[p] == RING_SLOT_W'(s)) begin
            fill_q[p][s] <= 1'b1;
          end else if (pipe_release_slot == RING_SLOT_W'(s) &&
                       (pipe_release_valid[p] || pipe_handover_valid[p])) begin
            fill_q[p][s] <= 1'b0;
          end else if (pipe_self_release[p] && s == PRE_SLOT) begin
            fill_q[p][s] <= 1'b0;
          end
          if (pipe_handover_valid[p] && !pipe_release_valid[p] &&
              pipe_release_slot == RING_SLOT_W'(s)) begin
            eq_q[p][s] <= 1'b1;
          end else if (eq_fft_ring_free_valid_i && eq_fft_ring_free_slot_i == RING_SLOT_W'(s)) begin
            eq_q[p][s] <= 1'b0;
          end
        end
      end
    end

    busy_owned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_busy[p] == (fill_q[p] | eq_q[p]))
    else $error("pipeline %0d busy slots disagree with their owners", p);

    read_back_owned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pipe_read_en[p] |-> fill_q[p][pipe_ring_slot[p]])
    else $error("pipeline %0d reads back a slot it does not hold", p);
  end

endmodule

