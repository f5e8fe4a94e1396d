// Checker of ssn_top: the sample count at the controller against the ports
module ssn_top_chk
  import ssn_pkg::*;
#(
    parameter int unsigned NANT = 2
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [  NANT-1:0] s_axis_ant_tvalid_i,
    input logic [  NANT-1:0] s_axis_ant_tready_o,
    input logic [TIME_W-1:0] ctl_count_i
);

  // Sets taken on the ports up to one, two, ... PORT_CTL_LAG cycles ago
  logic port_take;
  logic [PORT_CTL_LAG-1:0][TIME_W-1:0] port_sets_q;

  assign port_take = |(s_axis_ant_tvalid_i & s_axis_ant_tready_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_sets_q <= '0;
    end else begin
      port_sets_q[0] <= port_sets_q[0] + TIME_W'(port_take);
      for (int age = 1; age < PORT_CTL_LAG; age++) begin
        port_sets_q[age] <= port_sets_q[age-1];
      end
    end
  end

  // t_done and TIMEOUT count from the port cycle by taking PORT_CTL_LAG off
  // the cycle in which the controller sees the set, so the count it compares
  // must hold exactly the sets taken up to that port cycle
  a_port_ctl_lag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_count_i == port_sets_q[PORT_CTL_LAG-1])
  else
    $error(
        "sample count %0d at the controller, %0d sets taken up to PORT_CTL_LAG cycles before",
        $sampled(
            ctl_count_i
        ),
        $sampled(
            port_sets_q[PORT_CTL_LAG-1]
        )
    );

endmodule
