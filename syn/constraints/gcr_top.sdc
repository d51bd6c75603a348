# times in ps, the unit of the standard cell libraries
set clk_period 3125

# board-level budget at the ports, as shares of the period
# a negative minimum output delay is the hold time of the receiving register
set input_delay_max [expr {0.20 * $clk_period}]
set input_delay_min [expr {0.02 * $clk_period}]
set output_delay_max [expr {0.20 * $clk_period}]
set output_delay_min [expr {-0.02 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
