# Design repair of a Yosys netlist before timing, in the order of the flow
#
# The flow buffers the ports in global placement, repairs slew, capacitance
# and fanout in its resize step and fixes hold after the clock tree. We run
# the same commands on the unplaced netlist with ideal clocks, so the
# synthesis timing sees buffered nets instead of one driver on hundreds of
# pins. Wires have no length here.
#
# SYN_LEFS      technology, cell and macro LEF files
# SYN_LIBS      Liberty files of the slow corner, macros included
# SYN_NETLIST   Yosys netlist of one unit
# SYN_TOP       its top module
# SYN_SDC       constraints
# SYN_DONT_USE  cells the flow never places
# SYN_HOLD_MARGIN  hold margin of the flow, in ps
# SYN_OUT       repaired netlist

foreach lef $::env(SYN_LEFS) {
  read_lef $lef
}
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)
set_dont_use $::env(SYN_DONT_USE)

set cells_before [llength [get_cells -hierarchical *]]

buffer_ports
repair_design
repair_timing -hold -hold_margin $::env(SYN_HOLD_MARGIN)

puts [format "repair: cells %d -> %d" $cells_before [llength [get_cells -hierarchical *]]]
write_verilog $::env(SYN_OUT)
