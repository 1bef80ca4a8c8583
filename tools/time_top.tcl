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
