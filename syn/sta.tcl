# Timing of the synthesized or routed netlist at one corner
#
# SYN_LIBS     Liberty files of the corner, macros included
# SYN_NETLIST  Yosys netlists, the top and the units built alone, or the
#              routed netlist
# SYN_SPEF     parasitics of the routed netlist, empty before placement
# SYN_SDC      constraints
# SYN_TOP      top module
# SYN_PATHS    number of worst paths listed
# SYN_FANOUT   largest net fanout of a path counted as limited by its logic
# SYN_MACRO_FANOUT  most macro pins one net may drive
# SYN_OUT      report file

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top          [env_or SYN_TOP aqf_ftl_d]
set path_rows    [env_or SYN_PATHS 20]
set fanout_limit [env_or SYN_FANOUT 32]
set macro_limit  [env_or SYN_MACRO_FANOUT 64]
set out_file  $::env(SYN_OUT)

foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLIST) {
  read_verilog $netlist
}
link_design $top
read_sdc $::env(SYN_SDC)

# Data pins only before placement. The reset tree is a single unbuffered net
# there, so recovery and removal checks on the clear pins are left to the
# layout run. A clear never propagates to a flop output in either run.
set spef [env_or SYN_SPEF ""]
set sta_preset_clear_arcs_enabled 0
if {$spef eq ""} {
  set sta_recovery_removal_checks_enabled 0
} else {
  set sta_recovery_removal_checks_enabled 1
  read_spef $spef
  set_propagated_clock [all_clocks]
}

# Yosys names carry the RTL hierarchy with "." inside a flattened module and
# "/" between kept modules, and end in a cell suffix and the pin
proc rtl_name {name} {
  regsub -all {\\} $name {} name
  if {![regsub {\$_[A-Z0-9_]+_(/[A-Za-z0-9_]+)?$} $name {} name]} {
    regsub {/[A-Za-z0-9_]+$} $name {} name
  }
  return [string map {/ .} $name]
}

# A unit is the first one or two named instances below the core, or below
# the top when a unit was synthesized alone. Registers of the top itself
# count as the top and output ports as ports.
proc unit_of {path_end} {
  set pin [$path_end pin]
  if {[$pin is_top_level_port]} {
    return ports
  }
  set parts [split [rtl_name [get_full_name $pin]] .]
  set depth [expr {[string match aqf_ftl_? $::top] ? 2 : 1}]
  set unit {}
  foreach part [lrange $parts 0 end-1] {
    if {[string match g_* $part] || $part eq "u_core"} {
      continue
    }
    if {![string match u_* $part] || [llength $unit] == $depth} {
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

# Fanout across the kept hierarchy, not counting the driver
proc path_max_fanout {path_end} {
  set worst 0
  foreach pin [[$path_end path] pins] {
    if {[$pin is_driver] && ![$pin is_top_level_port]} {
      set fanout [expr {[llength [get_fanout -from $pin -pin_levels 1 -flat]] - 1}]
      if {$fanout > $worst} {
        set worst $fanout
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

# Worst slack of each kind of check, so that the release of the reset shows
# apart from setup and hold. A kind with no endpoint has no line.
puts $out "== checks"
puts $out [format "recovery_removal_checked %d" $sta_recovery_removal_checks_enabled]
foreach min_max {max min} {
  set worst [dict create]
  set count [dict create]
  foreach path_end [find_timing_paths -path_delay $min_max -group_path_count 10000000 \
                      -endpoint_path_count 1 -sort_by_slack] {
    set role [string map {" " _} [$path_end check_role]]
    set slack [ps [$path_end slack]]
    if {![dict exists $worst $role] || $slack < [dict get $worst $role]} {
      dict set worst $role $slack
    }
    if {$slack < 0} {
      dict incr count $role
    } elseif {![dict exists $count $role]} {
      dict set count $role 0
    }
  }
  dict for {role slack} $worst {
    puts $out [format "%s_worst_slack_ps %.1f" $role $slack]
    puts $out [format "%s_violating_endpoints %d" $role [dict get $count $role]]
  }
}

# One path per endpoint, worst first
set path_ends [find_timing_paths -path_delay max -group_path_count 10000000 \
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
set failing [dict create]
foreach path_end $path_ends {
  set unit [unit_of $path_end]
  if {[lsearch -exact $seen $unit] < 0} {
    lappend seen $unit
    puts $out [path_row $path_end]
  }
  if {[$path_end slack] < 0} {
    dict incr failing $unit
  }
}

puts $out "== failing endpoints per unit"
puts $out "endpoints unit"
dict for {unit count} $failing {
  puts $out [format "%9d %s" $count $unit]
}

# Before placement a net to hundreds of pins has no buffer tree yet and its
# delay alone can exceed the period. The worst path of every unit with no
# net above the fanout limit shows what the logic itself needs.
puts $out "== worst path per unit below the fanout limit $fanout_limit"
puts $out "     slack    arrival levels fanout  start -> end"
set done {}
foreach path_end $path_ends {
  set unit [unit_of $path_end]
  if {[lsearch -exact $done $unit] < 0 && [path_max_fanout $path_end] <= $fanout_limit} {
    lappend done $unit
    puts $out [path_row $path_end]
  }
}

# Macro inputs. Every bank should have its own registered address, write
# enable and data, so no net drives more than the limit of macro pins. A
# source is a flop reached through buffers and inverters only, a port, a tie
# cell or logic. Constant pins are not counted.
proc is_macro {cell} {
  return [string match fake* [get_property $cell ref_name]]
}

proc pin_source {pin depth} {
  if {[$pin is_top_level_port]} {
    return port
  }
  set ref [get_property [get_cells -of_objects $pin] ref_name]
  if {[string match *DFF* $ref]} {
    return flop
  }
  if {[string match TIE* $ref]} {
    return tie
  }
  if {$depth < 4 && ([string match BUF* $ref] || [string match INV* $ref] || [string match HB* $ref])} {
    foreach input [get_pins -of_objects [get_cells -of_objects $pin] -filter "direction == input"] {
      foreach driver [get_fanin -to $input -pin_levels 1 -flat] {
        if {$driver ne $input && [get_property $driver direction] ne "input"} {
          return [pin_source $driver [expr {$depth + 1}]]
        }
        if {$driver ne $input && [$driver is_top_level_port]} {
          return port
        }
      }
    }
  }
  return logic
}

set macro_pins 0
set drivers [dict create]
foreach macro [get_cells -hierarchical -filter "ref_name =~ fake*"] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if {[lsearch -exact {clk rclk wclk} [get_property $pin lib_pin_name]] >= 0} {
      continue
    }
    foreach driver [get_fanin -to $pin -pin_levels 1 -flat] {
      if {$driver eq $pin} {
        continue
      }
      if {[$driver is_top_level_port] || [get_property $driver direction] ne "input"} {
        incr macro_pins
        dict set drivers [get_full_name $driver] $driver
        break
      }
    }
  }
}

set macro_rows {}
set widest 0
set over 0
set unregistered 0
dict for {name driver} $drivers {
  set source [pin_source $driver 0]
  if {$source eq "tie"} {
    continue
  }
  set pins 0
  set first {}
  foreach load [get_fanout -from $driver -pin_levels 1 -flat] {
    if {$load ne $driver && ![$load is_top_level_port] && [is_macro [get_cells -of_objects $load]]} {
      incr pins
      if {$first eq {}} {
        set first [get_full_name $load]
      }
    }
  }
  set widest [expr {max($widest, $pins)}]
  if {$pins > $macro_limit} {
    incr over
  }
  if {$source ne "flop"} {
    incr unregistered
  }
  if {$pins > $macro_limit || $source ne "flop"} {
    lappend macro_rows [list $pins $source [rtl_name $name] [string map {/ .} $first]]
  }
}

puts $out "== macro inputs"
puts $out "macro_fanout_limit $macro_limit"
puts $out "macro_input_pins $macro_pins"
puts $out "macro_driver_nets [dict size $drivers]"
puts $out "macro_widest_net_pins $widest"
puts $out "macro_nets_over_limit $over"
puts $out "macro_unregistered_nets $unregistered"
puts $out "== macro input nets over the limit or not from a flop"
puts $out "  pins source driver -> first macro pin"
foreach row [lsort -integer -decreasing -index 0 $macro_rows] {
  puts $out [format "%6d %-6s %s -> %s" {*}$row]
}

puts $out "== end"
close $out

# Full text of the five worst paths for the owners
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > [file rootname $out_file].paths.rpt
