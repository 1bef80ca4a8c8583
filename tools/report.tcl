# reports and summary of the design in hand, sourced with $top and $out set;
# a figure that the reports do not give stops the run
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt

# worst paths by capturing clock, all starts and registers alone
foreach clock [get_clocks *] {
  set name [get_name $clock]
  report_checks -to $clock -path_count 200 -format end -digits 1 > $out/ends_$name.txt
  report_checks -to $clock -path_count 5 -digits 1 > $out/paths_$name.txt
  report_checks -from [all_registers -clock_pins] -to $clock -path_count 2000 -format end -digits 1 \
      > $out/internal_ends_$name.txt
  report_checks -from [all_registers -clock_pins] -to $clock -path_count 5 -digits 1 \
      > $out/internal_paths_$name.txt
}

# worst paths from registers into the outputs, of every clock
report_checks -from [all_registers -clock_pins] -to [all_outputs] -path_count 200 -format end -digits 1 > $out/output_ends.txt
report_checks -from [all_registers -clock_pins] -to [all_outputs] -path_count 5 -digits 1 > $out/output_paths.txt

# summary, one figure a line; a report that does not parse stops the run
proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

proc figure {text pattern what} {
  if {![regexp -line $pattern $text -> value]} {
    error "no $what in the reports"
  }
  return $value
}

set results [read_text $out/results.txt]
set summary [list "top $top"]
lappend summary "cells [figure $results {^cells (\d+)$} cells]"
lappend summary "registers [figure $results {^registers (\d+)$} registers]"
lappend summary "area [figure $results {^area ([\d.]+)$} area]"

set macro_count 0
set macro_area 0.0
# black boxes have no area and are not counted
foreach cell [get_cells -quiet -filter "is_macro==true" *] {
  set area [get_property $cell area]
  if {$area eq ""} {
    continue
  }
  incr macro_count
  set macro_area [expr {$macro_area + $area}]
}
lappend summary "macros $macro_count"
lappend summary [format "macro_area %.1f" $macro_area]

# slack, logic depth, start and end of the worst path in a pair of reports
proc worst_path {ends_file paths_file} {
  set ends [read_text $ends_file]
  if {![regexp -line {^Endpoint (\S+), slack (-?[\d.]+), from (\S+)} $ends -> end slack start]} {
    error "no timed path in $ends_file"
  }
  set paths [read_text $paths_file]
  set first [lindex [split [regsub {\n\s*\n} $paths "\x01"] "\x01"] 0]
  set stages [regexp -all -line {^\s+[-\d.]+\s+[-\d.]+ [v^].* -> } $first]
  if {$stages < 1} {
    error "no path in $paths_file"
  }
  # a register's clock-to-output arc is no logic level
  if {[string first / $start] >= 0} {
    incr stages -1
  }
  return [list $slack $stages $start $end]
}

foreach clock [get_clocks *] {
  set name [get_name $clock]
  lassign [worst_path $out/ends_$name.txt $out/paths_$name.txt] slack depth start end
  lappend summary "slack_$name $slack" "depth_$name $depth" "start_$name $start" "end_$name $end"
  lassign [worst_path $out/internal_ends_$name.txt $out/internal_paths_$name.txt] slack depth start end
  lappend summary "internal_slack_$name $slack" "internal_depth_$name $depth" \
      "internal_start_$name $start" "internal_end_$name $end"
}

# Outputs of a unit that other units read have a tight budget, so the worst path from
# a register may end at a port. The worst path between registers and macros alone is
# the first of the endpoints that is a pin.
proc worst_inside {ends_file} {
  foreach line [split [read_text $ends_file] "\n"] {
    if {[regexp {^Endpoint (\S+/\S+), slack (-?[\d.]+), from (\S+)} $line -> end slack start]} {
      return [list $slack $start $end]
    }
  }
  error "no path between registers in $ends_file"
}

foreach clock [get_clocks *] {
  set name [get_name $clock]
  lassign [worst_inside $out/internal_ends_$name.txt] slack start end
  lappend summary "register_slack_$name $slack" "register_start_$name $start" \
      "register_end_$name $end"
}

# The glue of the whole design, synthesized with every unit a black box, has
# no register that drives an output, so only there an empty report is no error.
set glue [expr {[info exists boxes] && [llength $boxes] > 0}]
if {$glue && ![regexp -line {^Endpoint } [read_text $out/output_ends.txt]]} {
  lappend summary "output_slack none"
} else {
  lassign [worst_path $out/output_ends.txt $out/output_paths.txt] slack depth start end
  lappend summary "output_slack $slack" "output_depth $depth" "output_start $start" "output_end $end"
}

set channel [open $out/summary.txt w]
puts $channel [join $summary "\n"]
close $channel
