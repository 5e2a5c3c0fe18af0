# Layout constraints, in picoseconds

set clock_period 2600
set input_max 520
set input_min 50
set output_max 520
set output_min 50

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

if {[current_design] eq "ume_top"} {
  # Count the engine's port delays from the clock's arrival at the register
  # behind o_irq, at each corner, because the SoC balances its registers at the
  # ports with the engine's own tree. A fixed latency would miss that tree at
  # one corner, since its insertion delay at WC is nearly twice that at BC.
  set reference {}
  foreach pin [get_fanin -to [get_ports o_irq] -startpoints_only] {
    if {[get_property $pin is_register_clock]} {
      lappend reference $pin
    }
  }
  if {[llength $reference] != 1} {
    error "found [llength $reference] registers behind o_irq, not one"
  }
} else {
  # Pick a flip-flop to stand for the neighbours' registers, which sit on the
  # same tree in the engine. The macros are left out, because their leaves are
  # built short by the clock delay inside them.
  set flops [get_cells [all_registers -edge_triggered -cells] -filter "is_memory == 0"]
  set clock_pins {}
  foreach pin [get_pins -of_objects $flops -filter "is_register_clock == 1"] {
    lappend clock_pins [get_full_name $pin]
  }
  if {[llength $clock_pins] == 0} {
    error "no flip-flop to time the ports against"
  }
  set reference [get_pins [lindex [lsort $clock_pins] 0]]
}

# Budget the neighbouring logic at every port, from the clock's arrival at the
# reference register at each corner. Counted from the ideal edge, a block laid
# out alone would pad its inputs for a hold miss of its whole insertion delay,
# which the engine does not have.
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

# Hold every net to the cells' 320 ps transition limit
set_max_transition 320 [current_design]
