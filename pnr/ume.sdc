# Layout constraints, in picoseconds

set clock_period 2600
set input_max 520
set input_min 50
set output_max 520
set output_min 50

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# Budget the neighbouring logic at every port
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Hold scan enable low, because functional timing has no shift mode
set test_enable [get_ports -quiet i_test_en]
if {[llength $test_enable] > 0} {
  set_case_analysis 0 $test_enable
}

# Time the resets on register data pins only. Their gating of the handshake
# outputs is held for many cycles, so the paths from the reset ports to the
# outputs are cut.
set resets [get_ports -quiet {i_rst_n i_warm_rst_n i_cold_rst_n}]
if {[llength $resets] > 0} {
  set_false_path -from $resets -to [all_outputs]
}

# Hold every net to the cells' 320 ps transition limit
set_max_transition 320 [current_design]
