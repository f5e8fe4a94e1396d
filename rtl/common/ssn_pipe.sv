// Valid/ready register slice with full throughput and registered ready
module ssn_pipe #(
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
  logic main_valid_q;
  logic spare_valid_q;
  logic main_load;
  logic spare_load;

  assign in_ready_o = !spare_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o = main_q;

  // Main takes the input when empty or draining, else the spare holds it
  assign main_load = in_ready_o && in_valid_i && (!main_valid_q || out_ready_i);
  assign spare_load = in_ready_o && in_valid_i && main_valid_q && !out_ready_i;

  always_ff @(posedge clk_i) begin
    if (main_load) begin
      main_q <= in_data_i;
    end else if (spare_valid_q && out_ready_i) begin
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
    end else begin
      if (spare_valid_q && out_ready_i) begin
        main_valid_q <= 1'b1;
        spare_valid_q <= 1'b0;
      end else if (main_load) begin
        main_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        main_valid_q <= 1'b0;
      end
      if (spare_load) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

endmodule
