# Cells, routed nets and router DRC of a finished layout
#
# PNR_ODB        final database of the flow
# PNR_ROUTE_LOG  log of the detailed route step
# PNR_OUT        report file

read_db $::env(PNR_ODB)
set block [ord::get_db_block]

# Cells, without taps, fillers and decaps
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}

# A signal net with two pins or more must have a routed wire
set signal_nets 0
set routed 0
set unrouted {}
foreach net [$block getNets] {
  if {[lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  } else {
    incr routed
  }
}

# The router's own count after its last iteration. A log without that line
# means the step did not finish, which fails the report.
set violations -1
set log [open $::env(PNR_ROUTE_LOG) r]
foreach line [split [read $log] "\n"] {
  if {[regexp {Number of violations = (\d+)} $line -> count]} {
    set violations $count
  }
}
close $log
if {$violations < 0} {
  puts stderr "pnr_check: no violation count in $::env(PNR_ROUTE_LOG)"
  exit 1
}

set out [open $::env(PNR_OUT) w]
puts $out "== layout"
puts $out "cells $cells"
puts $out "standard_cells [expr {$cells - $macros}]"
puts $out "macros $macros"
puts $out "signal_nets $signal_nets"
puts $out "routed_nets $routed"
puts $out "unrouted_nets [llength $unrouted]"
puts $out "drc_violations $violations"
puts $out "== end"
close $out
foreach name [lrange $unrouted 0 19] {
  puts "unrouted: $name"
}
