# times in ps, as in the ASAP7 libraries
set clock_period 2222
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 40
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk_i]
# jitter only, because the flow propagates the clock through the built tree.
# jitter moves the capturing edge of the next cycle but not the launching edge
# of a hold check, so hold has none.
set_clock_uncertainty -setup 40 [get_clocks clk]
set_clock_uncertainty -hold 0 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# port loads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
