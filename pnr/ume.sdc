# Layout constraints, in picoseconds

set clock_period 2600
set input_max 520
set input_min 50
set output_max 520
set output_min 50

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# Pick a flip-flop to stand for the neighbours' registers. The macros are
# left out, because their leaves are built short by the clock delay inside them.
set flops [get_cells [all_registers -edge_triggered -cells] -filter "is_memory == 0"]
set clock_pins {}
foreach pin [get_pins -of_objects $flops -filter "is_register_clock == 1"] {
  lappend clock_pins [get_full_name $pin]
}
if {[llength $clock_pins] == 0} {
  error "no flip-flop to time the ports against"
}
set reference [get_pins [lindex [lsort $clock_pins] 0]]

# Budget the neighbouring logic at every port. The delays count from the
# clock's arrival at the reference flop, at each corner, because in the engine
# the registers beyond the ports sit on the same tree as this block's own.
# Counted from the ideal edge, a block laid out alone would pad its inputs for
# a hold miss of its whole insertion delay, which the engine does not have.
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_max -clock clk -reference_pin $reference $inputs
set_input_delay -min $input_min -clock clk -reference_pin $reference $inputs
set_output_delay -max $output_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $reference [all_outputs]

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
