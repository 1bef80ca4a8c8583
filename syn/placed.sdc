# recovery and removal are timed again once the reset nets can be buffered
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
}

# Ports move to virtual clocks of the same periods, which the router gives the
# arrival of the block's own clock tree at its registers, corner by corner
# from the clock tree on. A unit laid out alone then meets neighbours whose
# registers sit behind a tree like its own.
# Timed from the ideal edge, every input would look early by the whole tree
# delay, and hold repair would pad every input path by that much. The port
# budgets are those of the block's constraints.
set real_clocks {}
foreach clock [all_clocks] {
  if {[llength [get_property $clock sources]] > 0} {
    lappend real_clocks [get_name $clock]
  }
}

foreach clock $real_clocks {
  set period($clock) [get_property [get_clocks $clock] period]
  create_clock -name ${clock}_ports -period $period($clock)
}

proc port_clock {port real_clocks} {
  set name [get_full_name $port]
  foreach clock $real_clocks {
    if {$clock ne "core" && [string match ${clock}_* $name]} {
      return $clock
    }
  }
  return core
}

foreach port [all_inputs -no_clocks] {
  set clock [port_clock $port $real_clocks]
  unset_input_delay -clock [get_clocks $clock] $port
  set_input_delay -clock ${clock}_ports -max [expr {0.30 * $period($clock)}] $port
  set_input_delay -clock ${clock}_ports -min [expr {0.05 * $period($clock)}] $port
}

foreach port [all_outputs] {
  set clock [port_clock $port $real_clocks]
  unset_output_delay -clock [get_clocks $clock] $port
  set_output_delay -clock ${clock}_ports -max [expr {0.30 * $period($clock)}] $port
  set_output_delay -clock ${clock}_ports -min [expr {-0.05 * $period($clock)}] $port
}

# crossings between the asynchronous domains, each held to the shorter
# period as for the real clocks
foreach from $real_clocks {
  foreach to $real_clocks {
    if {$from ne $to} {
      foreach launch [list $from ${from}_ports] {
        foreach capture [list $to ${to}_ports] {
          set limit [expr {min($period($from), $period($to))}]
          set_max_delay $limit -ignore_clock_latency -from [get_clocks $launch] -to [get_clocks $capture]
          set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
        }
      }
    }
  }
}
