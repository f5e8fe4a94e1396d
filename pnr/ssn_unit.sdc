# Layout constraints of one unit, one 575 MHz clock (times in ps)

set clock_period 1739
set clock_port [get_ports clk_i]
set reset_port [get_ports rst_ni]

create_clock -name clk -period $clock_period $clock_port

# We keep 50 ps for the clock tree's skew and the routed wires
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets, as shares of the period, the same as for the whole design
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min [expr {0.00 * $clock_period}]

set data_inputs [list]
foreach port [all_inputs] {
  if {[get_full_name $port] ne "clk_i"} {
    lappend data_inputs $port
  }
}

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Timing exception: until placement has buffered it, the reset reaches every
# register through one unbuffered net, whose delay would steer synthesis and
# placement. The layout hook pnr/reset_timing.tcl takes this line back before
# clock tree synthesis, so recovery and removal at the registers are timed
# and repaired from then on, and in every figure that make pnr reports.
set_false_path -from $reset_port
