# recovery and removal are timed again once the reset nets can be buffered
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
}
