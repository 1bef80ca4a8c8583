# gatesyn tools/time_top.tcl TOP OUTDIR THREADS SDCS LIBS NETLISTS
# Times TOP as written in NETLISTS (the top's own logic with its units as
# netlists of their own) without synthesizing it again, and writes the same
# reports and summary as tools/synth.tcl.
lassign $argv top out threads sdcs libs netlists

file mkdir $out
set_thread_count $threads

foreach lib $libs {
  read_liberty $lib
}
set_layout_estimate -figures {pin_trees 4 hand_over 0}

read_verilog {*}$netlists
link_design -as_written $top

foreach sdc $sdcs {
  read_sdc $sdc
}

source [file join [file dirname [info script]] report.tcl]

# Paths between units: the worst path to each of the 20,000 worst register
# endpoints, of which those that start in another unit are kept, the worst
# for each pair of units. The cells of a unit carry its instance name before
# a dot.
report_checks -from [all_registers -clock_pins] -path_count 20000 -format end -digits 1 \
    > $out/register_ends_core.txt
set channel [open $out/register_ends_core.txt r]
array set worst {}
while {[gets $channel line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack (-?[\d.]+), from (\S+)} $line -> end slack start]} {
    continue
  }
  set from [lindex [split $start .] 0]
  set to [lindex [split $end .] 0]
  if {$from ne $to && ![info exists worst($from,$to)]} {
    set worst($from,$to) [list $slack $start $end]
  }
}
close $channel
set rows {}
foreach pair [array names worst] {
  lassign [split $pair ,] from to
  lassign $worst($pair) slack start end
  lappend rows [list $slack $from $to $start $end]
}
set channel [open $out/boundary_core.txt w]
foreach row [lsort -real -index 0 $rows] {
  puts $channel [join $row " "]
}
close $channel
