# Synthesis of the whole engine

# Take the top, file list, constraints, output folder, threads and Liberty files
lassign $argv top file_list sdc out_dir threads
set libs [lrange $argv 5 end]
set path_ends 20000
set worst_pairs 10

proc say {text} {
  puts "synth: $text"
  flush stdout
}

# Stop on a report that is missing or cannot be read
proc give_up {text} {
  say "FAILED: $text"
  exit 1
}

proc read_report {name} {
  global out_dir
  set path $out_dir/$name
  if {![file exists $path] || [file size $path] == 0} {
    give_up "report $name is missing or empty"
  }
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return $text
}

proc report_number {name pattern what} {
  if {![regexp -line $pattern [read_report $name] -> value] || ![string is double -strict $value]} {
    give_up "no $what in report $name"
  }
  return $value
}

# Name the unit of a pin: a port, the top's own logic, or the instance under the top
proc unit_of {pin} {
  if {[string first / $pin] < 0} {
    return port
  }
  set dot [string first . $pin]
  if {$dot < 0 || $dot > [string first / $pin]} {
    return top
  }
  return [string range $pin 0 [expr {$dot - 1}]]
}

# Drop the register tag from a pin name for printing
proc short_pin {pin} {
  regsub {\$_[A-Z0-9_]+_/} $pin / pin
  return $pin
}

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

# Read the cells, macros last
say "reading [llength $libs] Liberty files"
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*} $libs
set macro_cells {}
foreach lib $libs {
  if {[string match fake* [file tail $lib]]} {
    lappend macro_cells [file rootname [file tail $lib]]
  }
}

# Read and link the design
set sources [list_sources $file_list]
say "reading [llength $sources] sources from $file_list"
set_design_rules -same_polarity
read_rtl -top $top -define UME_ASAP7_CELLS {*}$sources
link_design $top
say "reading constraints $sdc"
read_sdc $sdc
set_thread_count $threads

# Gate the clock of every register bank that has a write enable
set_clock_gating

# Count the wire of each sink as the timing report does. The report times wires
# by fan-out alone, at 0.293 fF a sink, while the build aims at its layout
# estimate, which counts 0.177 fF a sink plus the placed wire. In the whole
# design that estimate came out lighter than the report on the AES lanes, so
# the build met its own estimate there while the report missed the clock.
set_layout_estimate -figures {wire_per_sink 0.293}

# Build and write, with the stages and hints for the equivalence check
say "synthesizing $top on $threads threads, with clock gating"
file delete -force $out_dir/hints
synthesize -stages $out_dir/hints
write_netlist $out_dir/$top.v
write_hints $out_dir/hints
if {![file exists $out_dir/hints/hints.lec]} {
  give_up "no hints for the equivalence check in $out_dir/hints"
}
say "netlist written to $out_dir/$top.v, hints to $out_dir/hints"

# Write the reports
say "writing reports"
report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 10 > $out_dir/worst_paths.rpt
report_checks -path_count $path_ends -format end > $out_dir/endpoints.rpt
write_register_record $out_dir/registers.tsv

# Read slack, area and counts back
set failures {}
set worst [report_number results.rpt {^worst slack (\S+)$} "worst slack"]
set total [report_number results.rpt {^total negative slack (\S+)$} "total negative slack"]
set flops [report_number results.rpt {^registers (\S+)$} "register count"]
set area [report_number area.rpt {^area (\S+)$} "cell area"]
set period [get_property [get_clocks clk] period]
if {![string is double -strict $period] || $period <= 0} {
  give_up "no clock period in the constraints"
}
say [format "worst setup slack %.1f ps at a %.0f ps clock (total negative %.1f ps)" \
  $worst $period $total]
if {$worst < 0} {
  lappend failures "the clock is missed by [format %.1f [expr {-$worst}]] ps"
}

set macro_count 0
set macro_area 0.0
set macro_list {}
set cell_text [read_report cells.rpt]
foreach cell $macro_cells {
  if {![regexp -line "^\\s*(\\d+)\\s+(\\S+)\\s+$cell\$" $cell_text -> count cell_area]} {
    set count 0
    set cell_area 0.0
  }
  incr macro_count $count
  set macro_area [expr {$macro_area + $cell_area}]
  lappend macro_list "$cell $count"
}
set gate_count 0
foreach {- count} [regexp -all -inline -line {^\s*(\d+)\s+\S+\s+ICGx\d+_ASAP7_75t_R$} $cell_text] {
  incr gate_count $count
}
say [format "cell area %.1f um2, of which macros %.1f um2" $area $macro_area]
say "macros $macro_count ([join $macro_list {, }])"

# Count the flops behind a clock gate, and the others by unit. Merged bits
# name the flop of their twin without its gate, so only the flop's own line
# decides.
set cells [dict create]
set gated [dict create]
set record_lines 0
foreach line [split [read_report registers.tsv] "\n"] {
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  set fields [split $line "\t"]
  if {[llength $fields] != 6} {
    give_up "unreadable line in registers.tsv: $line"
  }
  incr record_lines
  lassign $fields - fate cell - - detail
  if {$cell eq "-"} {
    continue
  }
  dict set cells $cell 1
  if {$fate ne "merged" && [string match "*behind the clock gate *" $detail]} {
    dict set gated $cell 1
  }
}
if {$record_lines == 0} {
  give_up "no register in registers.tsv"
}
if {[dict size $cells] != $flops} {
  give_up "registers.tsv names [dict size $cells] flops, results.rpt $flops"
}
set ungated [dict create]
foreach cell [dict keys $cells] {
  if {![dict exists $gated $cell]} {
    dict incr ungated [unit_of $cell/Q]
  }
}
set gated_count [dict size $gated]
set ungated_count [expr {$flops - $gated_count}]
say "flops $flops, clock gates $gate_count"
say [format "flops behind a clock gate %d (%.1f%%), ungated %d" $gated_count \
  [expr {100.0 * $gated_count / $flops}] $ungated_count]
say "ungated flops by unit"
foreach item [lsort -integer -decreasing -index 1 [lmap {unit count} $ungated {list $unit $count}]] {
  say [format "  %-24s %7d" {*}$item]
}
if {$ungated_count == 0} {
  say "  none"
}

# Group the worst endpoints by start and end unit
set pairs [dict create]
set end_count 0
foreach line [split [read_report endpoints.rpt] "\n"] {
  if {$line eq ""} {
    continue
  }
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]
      || ![string is double -strict $slack]} {
    give_up "unreadable line in endpoints.rpt: $line"
  }
  incr end_count
  set key "[unit_of $start] -> [unit_of $end]"
  if {![dict exists $pairs $key]} {
    dict set pairs $key [list $slack $start $end 0]
  }
  if {$slack < 0} {
    dict set pairs $key [lreplace [dict get $pairs $key] 3 3 \
      [expr {[lindex [dict get $pairs $key] 3] + 1}]]
  }
}
if {$end_count == 0} {
  give_up "no timed endpoint in endpoints.rpt"
}

set ranked [lsort -real -index 1 [lmap key [dict keys $pairs] {
  list $key [lindex [dict get $pairs $key] 0]
}]]
say "ten worst paths by start and end unit, from the $end_count worst endpoints"
set rank 0
set detail $out_dir/unit_paths.rpt
file delete $detail
foreach item [lrange $ranked 0 [expr {$worst_pairs - 1}]] {
  incr rank
  lassign [dict get $pairs [lindex $item 0]] slack start end failing
  say [format "  %2d %9.1f  %-32s %4d failing  %s -> %s" $rank $slack [lindex $item 0] \
    $failing [short_pin $start] [short_pin $end]]
  report_checks -from [list $start] -to [list $end] >> $detail
}

# Find every combinational path from an input port to an output port
say "port paths from inputs to outputs"
set clock_ports [get_ports -quiet i_clk]
set structural [dict create]
foreach output [all_outputs] {
  foreach start [get_fanin -to $output -startpoints_only] {
    if {[get_property $start is_port] && [lsearch -exact $clock_ports $start] < 0} {
      regsub {\[\d+\]$} [get_full_name $start] {} bus
      dict lappend structural "$bus [get_full_name $output]" $start
    }
  }
}

# Time each input bus once, to tell timed paths from those the constraints cut
set bus_starts [dict create]
set bus_ends [dict create]
dict for {key starts} $structural {
  lassign $key bus output
  foreach start $starts {
    dict set bus_starts $bus [get_full_name $start] $start
  }
  dict set bus_ends $bus $output [get_ports $output]
}
set timed [dict create]
dict for {bus starts} $bus_starts {
  set ends [dict values [dict get $bus_ends $bus]]
  report_checks -from [dict values $starts] -to $ends -path_count [llength $ends] -format end \
    > $out_dir/port_paths.rpt
  foreach line [split [read_report port_paths.rpt] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (\S+), from} $line -> output slack]} {
      dict set timed "$bus $output" $slack
    } elseif {$line ne "" && ![string match "*no path*" $line]} {
      give_up "unreadable line in port_paths.rpt: $line"
    }
  }
}

# List timed paths first, each output with its input buses
set lines {}
set timed_count 0
dict for {key starts} $structural {
  lassign $key bus output
  set bits [llength [lsort -unique $starts]]
  if {[dict exists $timed $key]} {
    incr timed_count
    set order 0
    set state [format "timed, slack %.1f ps" [dict get $timed $key]]
  } else {
    set order 1
    set state "cut by the constraints"
  }
  lappend lines [list $order $output $bus [format "  %-14s <- %-14s %3d bit%s, %s" \
    $output $bus $bits [expr {$bits == 1 ? " " : "s"}] $state]]
}
foreach line [lsort -index 0 -integer [lsort -index 1 [lsort -index 2 $lines]]] {
  say [lindex $line 3]
}
if {[dict size $structural] == 0} {
  say "  none"
}
if {$timed_count > 0} {
  lappend failures "$timed_count timed paths from input to output ports"
}

# End with the verdict
if {[llength $failures] > 0} {
  give_up [join $failures {; }]
}
say "passed"
