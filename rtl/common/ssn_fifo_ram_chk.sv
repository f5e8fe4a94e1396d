// Checker of ssn_fifo_ram: split of the entries between stage and RAM
/* verilator lint_off UNUSEDSIGNAL */
module ssn_fifo_ram_chk #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned RAM_WORDS = 30,
    parameter int unsigned STAGE_DEPTH = 2,
    parameter int unsigned COUNT_W = 6
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               in_ready_o,
    input logic               out_valid_o,
    input logic [COUNT_W-1:0] count_o,
    input logic [        1:0] stage_count_q,
    input logic               read_pending_q,
    input logic [COUNT_W-1:0] ram_count_q,
    input logic               bypass,
    input logic               ram_write,
    input logic               ram_read
);

  localparam int unsigned IN_STAGE = STAGE_DEPTH;

  count_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(count_o) == 32'(ram_count_q) + 32'(stage_count_q) + 32'(read_pending_q))
  else
    $error(
        "FIFO count %0d, RAM %0d, stage %0d, read %0d",
        count_o,
        ram_count_q,
        stage_count_q,
        read_pending_q
    );

  count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) <= DEPTH)
  else $error("FIFO count %0d above depth %0d", count_o, DEPTH);

  stage_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(stage_count_q) + 32'(read_pending_q) <= IN_STAGE)
  else $error("output stage overfilled: %0d held, read %0d", stage_count_q, read_pending_q);

  // The RAM holds entries only behind a full stage, so the head is always
  // the oldest entry and a pop never finds the stage empty
  stage_full_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_count_q != '0 |-> 32'(stage_count_q) + 32'(read_pending_q) == IN_STAGE)
  else $error("RAM holds %0d entries behind a stage of %0d", ram_count_q, stage_count_q);

  valid_when_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (count_o != '0))
  else $error("output valid %0b with %0d entries", out_valid_o, count_o);

  ready_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == (32'(count_o) != DEPTH))
  else $error("input ready %0b with %0d entries", in_ready_o, count_o);

  ram_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_write |-> 32'(ram_count_q) < RAM_WORDS && DEPTH > STAGE_DEPTH)
  else $error("RAM write with %0d of %0d words used", ram_count_q, RAM_WORDS);

  ram_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_read |-> ram_count_q != '0)
  else $error("RAM read with no word stored");

  bypass_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass |-> ram_count_q == '0)
  else $error("push bypassed %0d words in the RAM", ram_count_q);

endmodule
