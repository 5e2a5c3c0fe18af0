# Synthesis of one unit alone

# Take the top, file list, constraints, output folder, threads, parameters,
# rewrites and Liberty files
lassign $argv top file_list sdc out_dir threads params rewrites
set libs [lrange $argv 7 end]

# Read the cells, macros last
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*} $libs

# Read the sources named by the file list and the lists it includes
proc list_sources {file_list} {
  set handle [open $file_list r]
  set sources {}
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[lindex $line 0] eq "-f"} {
      set sources [concat $sources [list_sources [lindex $line 1]]]
    } else {
      lappend sources $line
    }
  }
  close $handle
  return $sources
}

set sources [list_sources $file_list]

set rtl_options [list -top $top -define UME_ASAP7_CELLS]
if {$params ne "-"} {
  foreach param [split $params ","] {
    lappend rtl_options -parameter $param
  }
}
set_design_rules -same_polarity
read_rtl {*}$rtl_options {*}$sources
link_design $top
read_sdc $sdc
set_thread_count $threads

# Build, write and report
if {$rewrites eq "provable"} {
  synthesize -provable -stages $out_dir/stages
} else {
  synthesize -stages $out_dir/stages
}
write_netlist $out_dir/$top.v
report_cell_usage
report_checks -path_count 3
report_results
puts "unit worst slack [format %.1f [worst_slack -max]]"
