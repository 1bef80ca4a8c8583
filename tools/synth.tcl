# gatesyn tools/synth.tcl TOP FILELIST OUTDIR THREADS SDCS DEFINES DONT_USE LIBS KEEP
# SDCS, DEFINES, DONT_USE, LIBS and KEEP are lists; the macros' Liberty files
# come last in LIBS, since the first file sets the units. The modules in KEEP
# stay whole with the ports of the text, for testbenches that look inside.
lassign $argv top filelist out threads sdcs defines dont_use libs keep

# file lists: -f nests, -I and +incdir+ name include folders
proc read_filelist {path files_var includes_var} {
  upvar $files_var files
  upvar $includes_var includes
  set channel [open $path r]
  set words [regsub -all {(//|#)[^\n]*} [read $channel] {}]
  close $channel
  set words [split [string trim [regsub -all {\s+} $words { }]] { }]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq ""} {
      continue
    } elseif {$word eq "-f"} {
      incr index
      read_filelist [lindex $words $index] files includes
    } elseif {[string match -I* $word]} {
      lappend includes [string range $word 2 end]
    } elseif {[string match +incdir+* $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} {
          lappend includes $dir
        }
      }
    } else {
      lappend files $word
    }
  }
}

file mkdir $out
set_thread_count $threads

foreach lib $libs {
  read_liberty $lib
}
set_dont_use $dont_use

# Trees of buffers on wide fan-out are built here rather than left to
# layout, so the netlist's own timing counts their delay. Optimization
# counts paths between registers 8% longer than they are, because without
# a margin gatesyn sizes a block to its own layout estimate and trades the
# rest of the period for area by undoing fast adders. The reports time the
# netlist against the clock itself, without the margin.
set_layout_estimate -figures {pin_trees 4 hand_over 0 derate 0.08}

# registers keep their polarity, so the netlist pairs with the RTL
set_design_rules -same_polarity

set files {}
set includes {}
read_filelist $filelist files includes
set options [list -top $top]
foreach dir $includes {
  lappend options -include $dir
}
foreach define $defines {
  lappend options -define $define
}
read_rtl {*}$options {*}$files
if {[llength $keep] > 0} {
  set_keep_hierarchy -ports {*}$keep
}

foreach sdc $sdcs {
  read_sdc $sdc
}

synthesize -stages $out/stages

write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_self_check > $out/self_check.txt

# worst paths by capturing clock, all starts and registers alone
foreach clock [get_clocks *] {
  set name [get_name $clock]
  report_checks -to $clock -path_count 200 -format end -digits 1 > $out/ends_$name.txt
  report_checks -to $clock -path_count 5 -digits 1 > $out/paths_$name.txt
  report_checks -from [all_registers -clock_pins] -to $clock -path_count 200 -format end -digits 1 \
      > $out/internal_ends_$name.txt
  report_checks -from [all_registers -clock_pins] -to $clock -path_count 5 -digits 1 \
      > $out/internal_paths_$name.txt
}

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
foreach cell [get_cells -quiet -filter "is_macro==true" *] {
  incr macro_count
  set macro_area [expr {$macro_area + [get_property $cell area]}]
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

set channel [open $out/summary.txt w]
puts $channel [join $summary "\n"]
close $channel
