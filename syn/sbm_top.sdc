# times in picoseconds

set clock_period 2500
create_clock -name core_clk -period $clock_period [get_ports clk]

# port budgets, 20 percent of the period for the logic on the far side
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 50

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clk -max $input_delay_max $data_inputs
set_input_delay -clock core_clk -min $input_delay_min $data_inputs
set_output_delay -clock core_clk -max $output_delay_max [all_outputs]
set_output_delay -clock core_clk -min $output_delay_min [all_outputs]

