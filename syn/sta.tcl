# Pre-placement timing of the synthesized netlist at one corner
#
# SYN_LIBS     Liberty files of the corner, macros included
# SYN_NETLIST  Yosys netlist
# SYN_SDC      constraints
# SYN_TOP      top module
# SYN_PATHS    number of worst paths listed
# SYN_OUT      report file

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top       [env_or SYN_TOP aqf_ftl_d]
set path_rows [env_or SYN_PATHS 20]
set out_file  $::env(SYN_OUT)

foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $top
read_sdc $::env(SYN_SDC)

# Data pins only. The reset tree is a single unbuffered net before placement,
# so recovery and removal checks on the clear pins are left to the layout run.
set sta_recovery_removal_checks_enabled 0
set sta_preset_clear_arcs_enabled 0

# Flattened Yosys names carry the RTL hierarchy with "." and a cell suffix
proc rtl_name {name} {
  regsub -all {\\} $name {} name
  regsub {\$_[A-Z0-9_]+_(/[A-Za-z0-9_]+)?$} $name {} name
  regsub {/[A-Za-z0-9_]+$} $name {} name
  return $name
}

proc unit_of {name} {
  set parts [split $name .]
  if {[llength $parts] == 1} {
    return ports
  }
  set unit {}
  foreach part [lrange $parts 0 end-1] {
    if {[string match g_* $part]} {
      continue
    }
    if {![string match u_* $part] || [llength $unit] == 3} {
      break
    }
    lappend unit $part
  }
  if {$unit eq {}} {
    return top
  }
  return [join $unit .]
}

proc path_levels {path_end} {
  set levels 0
  foreach pin [[$path_end path] pins] {
    if {[$pin is_driver] && ![$pin is_top_level_port]} {
      incr levels
    }
  }
  return [expr {$levels > 0 ? $levels - 1 : 0}]
}

proc path_max_fanout {path_end} {
  set worst 0
  foreach pin [[$path_end path] pins] {
    if {[$pin is_driver]} {
      set net [get_nets -quiet -of_objects $pin]
      if {$net ne ""} {
        set fanout [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
        if {$fanout > $worst} {
          set worst $fanout
        }
      }
    }
  }
  return $worst
}

proc ps {time} {
  return [sta::time_sta_ui $time]
}

# Pins come end first and, for a register launch, start at the clock port
proc path_start {path_end} {
  set pins [lreverse [[$path_end path] pins]]
  set first [get_full_name [lindex $pins 0]]
  if {[llength $pins] > 1 && [lsearch -exact $::clock_ports $first] >= 0} {
    return [get_full_name [lindex $pins 1]]
  }
  return $first
}

proc path_row {path_end} {
  set start [rtl_name [path_start $path_end]]
  set end   [rtl_name [get_full_name [$path_end pin]]]
  return [format "%10.1f %10.1f %6d %7d  %s -> %s" \
    [ps [$path_end slack]] [ps [$path_end data_arrival_time]] [path_levels $path_end] \
    [path_max_fanout $path_end] $start $end]
}

set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}

set out [open $out_file w]

puts $out "== timing"
puts $out [format "clock_period_ps %.1f" [get_property [lindex [all_clocks] 0] period]]
puts $out [format "wns_ps %.1f" [expr {min(0.0, [ps [sta::worst_slack_cmd max]])}]]
puts $out [format "worst_slack_ps %.1f" [ps [sta::worst_slack_cmd max]]]
puts $out [format "tns_ps %.1f" [ps [sta::total_negative_slack_cmd max]]]
puts $out [format "violating_endpoints %d" [sta::endpoint_violation_count max]]
puts $out [format "hold_worst_slack_ps %.1f" [ps [sta::worst_slack_cmd min]]]
puts $out [format "hold_violating_endpoints %d" [sta::endpoint_violation_count min]]

# One path per endpoint, worst first
set path_ends [find_timing_paths -path_delay max -group_path_count 5000 \
  -endpoint_path_count 1 -sort_by_slack]

puts $out "== worst paths"
puts $out "     slack    arrival levels fanout  start -> end"
foreach path_end [lrange $path_ends 0 [expr {$path_rows - 1}]] {
  puts $out [path_row $path_end]
}

# Worst endpoint of every unit, by the hierarchy of the endpoint
puts $out "== worst path per unit"
puts $out "     slack    arrival levels fanout  start -> end"
set seen {}
foreach path_end $path_ends {
  set unit [unit_of [rtl_name [get_full_name [$path_end pin]]]]
  if {[lsearch -exact $seen $unit] < 0} {
    lappend seen $unit
    puts $out [path_row $path_end]
  }
}

puts $out "== end"
close $out

# Full text of the five worst paths for the owners
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > [file rootname $out_file].paths.rpt
