# Constraints for one unit synthesized alone, in picoseconds

set clock_period 2600
set input_max 520
set input_min 50
set output_max 520
set output_min 50

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# Budget the neighbouring units' logic at every port
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Leave resets and scan enable untimed because they are not buffered before placement
set_false_path -from [get_ports -quiet {i_rst_n i_cold_rst_n i_test_en}]
