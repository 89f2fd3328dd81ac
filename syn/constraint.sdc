# Iola-SDM timing constraints

set clk_period 1876
set input_max 375
set input_min 40
set output_max 375
set output_min 20

# The top's clock port is clk and a unit's is clk_i
create_clock -name clk -period $clk_period [get_ports -quiet {clk clk_i}]

# Port delays
set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Port loads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# The reset input asserts asynchronously and is released through the reset
# synchronizer, so it has no timing relation to clk.
set_false_path -from [get_ports rst_ni]
