# Corner and routing figures

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

proc rect_area {rect dbu} {
  return [expr {double([$rect dx]) * [$rect dy] / $dbu / $dbu}]
}

# Sum cell area by kind, leaving out fillers
set standard_area 0.0
set macro_area 0.0
set cell_count 0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER"} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
    incr macro_count
  } else {
    set standard_area [expr {$standard_area + $area}]
    incr cell_count
  }
}
set die_area [rect_area [$block getDieArea] $dbu]
set core_area [rect_area [$block getCoreArea] $dbu]
puts $signoff [format "die area %.1f um2" $die_area]
puts $signoff [format "core area %.1f um2" $core_area]
puts $signoff [format "standard cells %d area %.1f um2" $cell_count $standard_area]
puts $signoff [format "macros %d area %.1f um2" $macro_count $macro_area]
puts $signoff [format "utilization %.1f %%" \
  [expr {100.0 * ($standard_area + $macro_area) / $core_area}]]

# Worst slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
      -sort_by_slack]
    if {[llength $paths] == 0} {
      error "no $check path at corner $corner"
    }
    set slack [sta::time_sta_ui [[lindex $paths 0] slack]]
    puts $signoff [format "corner %s %s worst slack %.1f ps" $corner $check $slack]
  }
}

# Clock arrival at the reference of the port delays, read from the capture
# side of the worst output path of each check
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -to [all_outputs] -path_delay $delay -corner $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      error "no $check path to an output at corner $corner"
    }
    set arrival [sta::time_sta_ui [[lindex $paths 0] target_clk_delay]]
    puts $signoff [format "corner %s %s port reference arrival %.1f ps" $corner $check $arrival]
  }
}

# Worst slack from the resets to the outputs at each corner. Count the outputs
# that the resets reach and those timed from them, so that a cut shows.
set resets [get_ports -quiet {i_rst_n i_warm_rst_n i_cold_rst_n}]
set output_names {}
foreach port [all_outputs] {
  dict set output_names [get_full_name $port] 1
}
set reset_outputs {}
if {[llength $resets] > 0} {
  foreach pin [get_fanout -from $resets -endpoints_only] {
    set name [get_full_name $pin]
    if {[dict exists $output_names $name]} {
      lappend reset_outputs $name
    }
  }
}
set reset_outputs [lsort -unique $reset_outputs]
puts $signoff "reset outputs [llength $reset_outputs]"
if {[llength $reset_outputs] > 0} {
  set reset_ports [get_ports $reset_outputs]
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      set paths [find_timing_paths -from $resets -to $reset_ports -path_delay $delay \
        -corner $corner -endpoint_path_count 1 -group_path_count [llength $reset_outputs] \
        -sort_by_slack]
      set timed {}
      foreach path $paths {
        dict set timed [get_full_name [$path pin]] 1
      }
      puts $signoff [format "corner %s reset-to-output %s outputs timed %d" $corner $check \
        [dict size $timed]]
      if {[llength $paths] > 0} {
        set slack [sta::time_sta_ui [[lindex $paths 0] slack]]
        puts $signoff [format "corner %s reset-to-output %s worst slack %.1f ps" $corner $check \
          $slack]
      }
    }
  }
}

# Count signal nets with pins on two or more cells and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "unrouted nets $unrouted"
close $signoff
puts "Signoff figures written to $signoff_file"
