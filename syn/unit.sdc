# Loads in fF that the whole design puts on the outputs of a unit top
# synthesized alone, and the time by which those outputs must arrive. The
# whole design is timed from the unit netlists as written, with nothing
# between a unit's output register and the inputs that read it.

# outputs to other units; the block's own ports and the front end's merge
# outputs, which only the testbench reads, keep the block's constraints
set slot_outputs [get_ports -quiet slot_o*]
set other_outputs {}
foreach port [all_outputs] {
  set name [get_full_name $port]
  set block_port 0
  foreach pattern {slot_o* mac* dma_* prdata_o pready_o pslverr_o irq_o merge_*} {
    if {[string match $pattern $name]} {
      set block_port 1
    }
  }
  if {!$block_port} {
    lappend other_outputs $port
  }
}

# One bit of the book's slot reaches 136 inputs of the participant directory
# and the pattern tracker, 113 fF with the wire estimate of the whole design.
# Every slot output is driven for that load.
if {[llength $slot_outputs] > 0} {
  set_load 120.0 $slot_outputs
}

# Every other output reaches one unit or the top's response merge, whose
# netlists buffer an input to a few pins.
if {[llength $other_outputs] > 0} {
  set_load 10.0 $other_outputs
}

# A unit times its inputs from 30% of the period, so an output that another
# unit reads must have arrived by then. The front end's command ready is the
# exception, a gate after registers that the control unit reads, and keeps
# the block's budget.
set unit_outputs $slot_outputs
foreach port $other_outputs {
  if {[get_full_name $port] ne "cmd_ready_o"} {
    lappend unit_outputs $port
  }
}
if {[llength $unit_outputs] > 0} {
  set core_period [get_property [get_clocks core] period]
  set_output_delay -clock core -max [expr {0.70 * $core_period}] $unit_outputs
}
