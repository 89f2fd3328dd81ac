# Iola-SDM timing constraints

set clk_period 1876

# Port budgets in ps. The maximum delays leave a fifth of the period outside
# the block for the neighbour's clock to Q, its last gates and the wire. The
# minimum input delay is a neighbour flop's clock to Q at the fast corner
# (about 30 ps) and a short wire. The minimum output delay is negative
# because a receiving flop with no logic before it still needs its hold
# time (about 8 ps at the fast corner).
set input_max 375
set input_min 40
set output_max 375
set output_min -10

# The top's clock port is clk and a unit's is clk_i
create_clock -name clk -period $clk_period [get_ports -quiet {clk clk_i}]

# The flops at the far end of every port sit behind a clock tree like this
# block's own, so port delays refer to a virtual clock delayed by that tree's
# insertion delay at the fast corner. The latency is set as source latency
# because other latency on a virtual clock is dropped after clock tree
# synthesis.
set io_latency 75
create_clock -name clk_io -period $clk_period
set_clock_latency -source $io_latency [get_clocks clk_io]

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk_io $data_inputs
set_input_delay -min $input_min -clock clk_io $data_inputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min $output_min -clock clk_io [all_outputs]

# Port loads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# The top's rst_ni asserts asynchronously and is released through the reset
# synchronizer, so it has no timing relation to clk. A unit's rst_ni comes
# from that synchronizer's last flop, so its release is timed like data.
if {[llength [get_ports -quiet clk]] > 0} {
  set_false_path -from [get_ports rst_ni]
}
