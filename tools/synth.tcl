# gatesyn tools/synth.tcl TOP FILELIST OUTDIR THREADS SDCS DEFINES DONT_USE LIBS KEEP BOXES PORTS
# SDCS, DEFINES, DONT_USE, LIBS, KEEP and BOXES are lists; the macros' Liberty
# files come last in LIBS, since the first file sets the units. The modules in
# KEEP stay whole with the ports of the text, for testbenches that look
# inside, and those in BOXES are left as black boxes. PORTS is "linked" for a
# netlist that the whole design links as written, and empty for one that
# layout takes.
lassign $argv top filelist out threads sdcs defines dont_use libs keep boxes ports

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
# counts paths between registers 12% longer than they are, because without
# a margin gatesyn sizes a block to its own layout estimate and trades the
# rest of the period for area by undoing fast adders. With 8% the book's
# execute and header paths still landed up to 85 ps short from one small
# change to the next. The reports time the netlist against the clock
# itself, without the margin.
# gatesyn takes the load of an output to lie behind a buffer that layout puts
# at the port. A netlist linked as written gets no such buffer, so there the
# load falls on the cell that drives the port, which is sized for it.
set estimate_figures {pin_trees 4 hand_over 0 derate 0.12}
if {$ports eq "linked"} {
  set_layout_estimate -no_port_buffers -figures $estimate_figures
} else {
  set_layout_estimate -figures $estimate_figures
}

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
foreach box $boxes {
  lappend options -blackbox $box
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
report_self_check > $out/self_check.txt
source [file join [file dirname [info script]] report.tcl]
