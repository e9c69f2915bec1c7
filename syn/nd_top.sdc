# nd_top at 480 MHz; times in ps as in the ASAP7 libraries

set clk_period 2083
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# every port but the clock is launched or captured by logic on clk outside
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock clk -max [expr {0.40 * $clk_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.40 * $clk_period}] $data_outputs
set_output_delay -clock clk -min [expr {0.05 * $clk_period}] $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 2.0 $data_outputs
