# times in ps and loads in fF, the units of the platform's libraries
set core_period 1739
set mac_period 2560

# clocks
create_clock -name core -period $core_period [get_ports clk_i]

set mac_clocks {}
foreach clock {mac0 mac1 mac} {
  if {[llength [get_ports -quiet ${clock}_clk_i]] > 0} {
    create_clock -name $clock -period $mac_period [get_ports ${clock}_clk_i]
    lappend mac_clocks $clock
  }
}

set clocks [concat core $mac_clocks]

# Every crossing between the asynchronous domains goes through the
# synchronizer wrapper or the message fifo. Each crossing is held, without
# clock latency, to the shorter of the two periods. A Gray pointer is read
# correctly only while the skew between its bits stays below the period of
# the clock that launches it, and the core clock advances the message fifo's
# read pointer every cycle. The bound also keeps the quasi-static port
# settings ordinary short paths. Hold has no meaning between asynchronous
# clocks, so it is not checked there.
foreach from $clocks {
  foreach to $clocks {
    if {$from ne $to} {
      if {$from eq "core" || $to eq "core"} {
        set limit $core_period
      } else {
        set limit $mac_period
      }
      set_max_delay $limit -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to]
      set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
    }
  }
}

# ports by clock domain: mac0_*, mac1_* and a lone port's mac_* on their MAC
# clock, all others on the core clock
foreach clock $clocks {
  set inputs($clock) {}
  set outputs($clock) {}
}

foreach port [all_inputs -no_clocks] {
  set clock core
  foreach mac $mac_clocks {
    if {[string match ${mac}_* [get_full_name $port]]} {
      set clock $mac
    }
  }
  lappend inputs($clock) $port
}

foreach port [all_outputs] {
  set clock core
  foreach mac $mac_clocks {
    if {[string match ${mac}_* [get_full_name $port]]} {
      set clock $mac
    }
  }
  lappend outputs($clock) $port
}

# Logic outside the block keeps 30% of the period on each side at the slow
# corner. Inputs change no earlier than 5% of the period after the edge, and
# outputs must hold for 5% of it.
foreach clock $clocks {
  if {$clock eq "core"} {
    set period $core_period
  } else {
    set period $mac_period
  }
  if {[llength $inputs($clock)] > 0} {
    set_input_delay -clock $clock -max [expr {0.30 * $period}] $inputs($clock)
    set_input_delay -clock $clock -min [expr {0.05 * $period}] $inputs($clock)
  }
  if {[llength $outputs($clock)] > 0} {
    set_output_delay -clock $clock -max [expr {0.30 * $period}] $outputs($clock)
    set_output_delay -clock $clock -min [expr {-0.05 * $period}] $outputs($clock)
  }
}

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
