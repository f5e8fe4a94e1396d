// Checker for the common primitives: stream handshakes and order through
// ssn_fifo, ssn_pipe and ssn_skid, address ranges and port conflicts of the RAM wrappers
/* verilator lint_off UNUSEDSIGNAL */
module ssn_common_chk #(
    parameter int unsigned KIND = 0,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned ADDR_W = 2,
    parameter int unsigned COUNT_W = 3
) (
    input logic               clk_i,
    input logic               rst_ni,
    // Streams
    input logic               in_valid_i,
    input logic               in_ready_i,
    input logic [  WIDTH-1:0] in_data_i,
    input logic               out_valid_i,
    input logic               out_ready_i,
    input logic [  WIDTH-1:0] out_data_i,
    input logic [COUNT_W-1:0] count_i,
    // RAM ports
    input logic               read_i,
    input logic [ ADDR_W-1:0] read_addr_i,
    input logic               write_i,
    input logic [ ADDR_W-1:0] write_addr_i
);

  localparam int unsigned KIND_FIFO = 0;
  localparam int unsigned KIND_PIPE = 1;
  localparam int unsigned KIND_RAM_1P = 2;
  localparam int unsigned KIND_RAM_1R1W = 3;
  localparam int unsigned KIND_SKID = 4;

  if (KIND == KIND_FIFO || KIND == KIND_PIPE || KIND == KIND_SKID) begin : g_stream
    logic [WIDTH-1:0] expected[$];

    // Source side: what a producer must keep
    in_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     in_valid_i && !in_ready_i |=> in_valid_i && $stable(
        in_data_i
    ))
    else $error("stream source dropped or changed a beat before it moved");

    // Primitive side
    out_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     out_valid_i && !out_ready_i |=> out_valid_i && $stable(
        out_data_i
    ))
    else $error("stream output dropped or changed a beat before it moved");

    // Order and content
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        expected.delete();
      end else begin
        if (out_valid_i && out_ready_i) begin
          if (expected.size() == 0) begin
            $error("stream output beat with nothing accepted");
          end else begin
            if (out_data_i !== expected[0]) begin
              $error("stream output %h, expected %h", out_data_i, expected[0]);
            end
            void'(expected.pop_front());
          end
        end
        if (in_valid_i && in_ready_i) begin
          expected.push_back(in_data_i);
        end
      end
    end

    if (KIND == KIND_FIFO) begin : g_fifo
      count_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_i) <= DEPTH)
      else $error("FIFO count %0d above depth %0d", count_i, DEPTH);
      count_match :
      assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_i) == expected.size())
      else $error("FIFO count %0d, entries %0d", count_i, expected.size());
    end

    // A skid's ready is a flop: low in reset and whenever it holds two beats
    if (KIND == KIND_SKID) begin : g_skid
      skid_reset_ready :
      assert property (@(posedge clk_i) !rst_ni |-> !in_ready_i)
      else $error("skid ready in reset");
      skid_full :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       expected.size() <= 2 && (expected.size() == 2 -> !in_ready_i))
      else $error("skid holds %0d beats with ready %0b", expected.size(), in_ready_i);
    end
  end

  if (KIND == KIND_RAM_1P || KIND == KIND_RAM_1R1W) begin : g_ram
    read_range :
    assert property (@(posedge clk_i) read_i |-> 32'(read_addr_i) < DEPTH)
    else $error("RAM read address %0d outside %0d words", read_addr_i, DEPTH);
    write_range :
    assert property (@(posedge clk_i) write_i |-> 32'(write_addr_i) < DEPTH)
    else $error("RAM write address %0d outside %0d words", write_addr_i, DEPTH);
  end

  if (KIND == KIND_RAM_1R1W) begin : g_1r1w
    same_address :
    assert property (@(posedge clk_i) !(read_i && write_i && read_addr_i == write_addr_i))
    else $error("RAM read and write of address %0d in one cycle", read_addr_i);
  end

endmodule
