// Valid/ready register slice for unit boundaries. Every output, the ready
// included, comes straight from a flop, and ready stays low until the first
// clock edge after reset, so no beat is taken while the unit is in reset.
module ssn_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic [WIDTH-1:0] main_q;
  logic [WIDTH-1:0] spare_q;
  logic             main_valid_q;
  logic             spare_valid_q;
  logic             ready_q;
  logic             take;
  logic             main_load;
  logic             spare_load;
  logic             spare_move;
  logic             spare_valid_next;

  assign in_ready_o = ready_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o = main_q;

  // Ready is high only while the spare is empty, so a beat taken goes to
  // the main register when it is empty or drains, else to the spare
  assign take = in_valid_i && ready_q;
  assign main_load = take && (!main_valid_q || out_ready_i);
  assign spare_load = take && main_valid_q && !out_ready_i;
  assign spare_move = spare_valid_q && out_ready_i;
  assign spare_valid_next = spare_load || (spare_valid_q && !out_ready_i);

  always_ff @(posedge clk_i) begin
    if (main_load) begin
      main_q <= in_data_i;
    end else if (spare_move) begin
      main_q <= spare_q;
    end
    if (spare_load) begin
      spare_q <= in_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      if (main_load || spare_move) begin
        main_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        main_valid_q <= 1'b0;
      end
      spare_valid_q <= spare_valid_next;
      ready_q <= !spare_valid_next;
    end
  end

endmodule
