# laypnr -exit tools/pnr_check.tcl, with the environment of pnr_check in
# tools.mk: the routed design of the flow is checked at every corner, and
# OUT/signoff.txt gets a figure a line. Any failing figure ends with exit 1.
set results $::env(VQ_RESULTS)
set out $::env(VQ_OUT)
file mkdir $out

foreach lef $::env(VQ_LEFS) {
  read_lef $lef
}
set ::env(LIB_FILES) $::env(WC_LIB_FILES)
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc

# each corner in its own mode, with its own tree latency on the port clocks
source [file join [file dirname [info script]] pnr_align.tcl]
read_spef $results/6_final.spef

set figures {}
set failures {}

# timing at every corner
foreach corner $::env(VQ_CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  lappend figures [format "setup_%s %.1f" $corner $setup] [format "hold_%s %.1f" $corner $hold]
  if {$setup < 0} {
    lappend failures "setup at $corner"
  }
  if {$hold < 0} {
    lappend failures "hold at $corner"
  }
  report_checks -path_delay max -corner $corner -group_path_count 5 -digits 1 > $out/setup_$corner.txt
  report_checks -path_delay min -corner $corner -group_path_count 5 -digits 1 > $out/hold_$corner.txt
}

# latencies that the port clocks took at each corner, from the written modes
foreach corner $::env(VQ_CORNERS) {
  write_sdc -mode $corner -no_timestamp $out/final_$corner.sdc
  set channel [open $out/final_$corner.sdc r]
  set sdc [read $channel]
  close $channel
  set latencies [regexp -all -inline -line \
      {^set_clock_latency -source -(early|late) ([-\d.]+) \[get_clocks \{(\S+)\}\]$} $sdc]
  if {[llength $latencies] == 0} {
    lappend failures "no port clock latency at $corner"
  }
  foreach {line bound value clock} $latencies {
    lappend figures [format "latency_%s_%s_%s %.1f" $corner $clock $bound $value]
  }
}

# hold buffers of the layout, named by the repair
set hold_buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[regexp {^hold\d+$} [$inst getName]]} {
    incr hold_buffers
  }
}
lappend figures "hold_buffers $hold_buffers"

# every port but the clocks has a minimum and a maximum delay in the final
# SDC, which the flow writes one port a line
set channel [open $results/6_final.sdc r]
set sdc [read $channel]
close $channel
set clock_ports {}
foreach {line port} [regexp -all -inline -line {^create_clock .*\[get_ports \{([^\}]+)\}\]} $sdc] {
  lappend clock_ports $port
}
foreach {line bound port} [regexp -all -inline -line \
    {^set_(?:input|output)_delay .* -(min|max) .*\[get_ports \{([^\}]+)\}\]} $sdc] {
  set port_delay($port,$bound) 1
}
set ports_without_delay 0
foreach bterm [[ord::get_db_block] getBTerms] {
  set port [$bterm getName]
  if {[$bterm getSigType] in {POWER GROUND} || $port in $clock_ports} {
    continue
  }
  if {![info exists port_delay($port,min)] || ![info exists port_delay($port,max)]} {
    incr ports_without_delay
  }
}
if {[llength $clock_ports] == 0} {
  lappend failures "no clock in the final SDC"
}
lappend figures "ports_without_min_max_delay $ports_without_delay"
if {$ports_without_delay > 0} {
  lappend failures "ports without a minimum and a maximum delay"
}

# every signal net with two pins or more has wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
lappend figures "unrouted_nets $unrouted"
if {$unrouted > 0} {
  lappend failures "unrouted nets"
}

set wiring_faults [check_wiring]
lappend figures "wiring_faults $wiring_faults"
if {$wiring_faults > 0} {
  lappend failures "wiring faults"
}

# design rules of the router, rechecked on the final layout
drt::check_drc -output_file $out/drc.rpt
set drc 0
if {[file exists $out/drc.rpt]} {
  set channel [open $out/drc.rpt r]
  set report [read $channel]
  close $channel
  set drc [regexp -all -line {^\s*violation type:} $report]
  if {$drc == 0 && [string trim $report] ne ""} {
    lappend failures "design rule report not understood"
  }
} else {
  lappend failures "no design rule report"
}
lappend figures "drc_violations $drc"
if {$drc > 0} {
  lappend failures "design rule violations"
}

set channel [open $out/signoff.txt w]
puts $channel [join $figures "\n"]
close $channel
puts [join $figures "\n"]

if {[llength $failures] > 0} {
  puts "sign-off failed: [join $failures {, }]"
  exit 1
}
puts "sign-off passed"
