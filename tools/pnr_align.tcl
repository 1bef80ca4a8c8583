# laypnr, at every stage from the clock tree on and in the sign-off check: one
# mode a corner, each with the stage's constraints, and virtual clocks that
# follow the tree of their own corner. Under one mode a virtual clock has one
# latency, early from the tree at BC and late from the tree at WC, and every
# port would be padded for the spread between the corners.
set corners $::env(VQ_CORNERS)

# modes and scenes, once a process
if {[llength [get_modes]] == 1} {
  if {[llength [get_scenes]] > 1} {
    error "corners were defined before this hook; leave the flow's CORNERS unset and list them in VQ_CORNERS"
  }

  set channel [file tempfile constraints stage.sdc]
  close $channel
  write_sdc -no_timestamp $constraints

  # libraries of the other corners; the loaded ones stay as they are
  set loaded $::env(LIB_FILES)
  foreach corner $corners {
    foreach lib $::env(${corner}_LIB_FILES) {
      if {$lib ni $loaded} {
        read_liberty $lib
        lappend loaded $lib
      }
    }
  }

  # The first read_sdc -mode renames the default mode and drops what it held,
  # so every mode gets the written copy.
  foreach corner $corners {
    read_sdc -mode $corner $constraints
    define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
  }
  file delete $constraints

  # the flow's reports that follow go corner by corner
  set ::env(CORNERS) $corners
}

# Early is the first arrival at the registers and late the last one, as the
# clock latency report gives them. The first corner is left as the mode of
# commands, so the flow's SDC files hold the WC constraints.
foreach corner [lreverse $corners] {
  set_mode $corner
  align_virtual_clocks -follow -late_arrivals
}
