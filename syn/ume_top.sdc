# Constraints for the whole engine, in picoseconds

set clock_period 2600
set input_max 520
set input_min 50
set output_max 520
set output_min 50

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# Budget the system's logic at every port
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Hold scan enable low, because functional timing has no shift mode
set_case_analysis 0 [get_ports i_test_en]

# Cut the paths from the resets to the outputs, because the reset nets are not
# buffered before placement. The layout times them as single-cycle paths.
set_false_path -from [get_ports {i_rst_n i_warm_rst_n}] -to [all_outputs]

# Hold every net to the cells' 320 ps transition limit, so that synthesis
# buffers wide nets as layout will and its timing report counts them
set_max_transition 320 [current_design]
