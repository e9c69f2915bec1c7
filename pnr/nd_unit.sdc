# One unit of nd_top at 480 MHz, at the slow and fast corners; times in ps

set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]

# Every port but the clock is launched or captured by a register on clk in a
# neighbouring unit, so each gets a late and an early budget of its own.
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock clk -max [expr {0.40 * $clk_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.40 * $clk_period}] $data_outputs
set_output_delay -clock clk -min [expr {0.05 * $clk_period}] $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 2.0 $data_outputs
