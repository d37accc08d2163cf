# Aqueduct-FTL /D, one clock at 333 MHz (ASAP7 units: ps, fF)

set clk_period 3000
set clk_port   [get_ports clk_i]

create_clock -name clk_i -period $clk_period $clk_port

# Ports other than the clock and the reset
set data_inputs  {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

# The neighbouring blocks register their side of every interface, so we give
# them 40% of the period at most and allow their data to change right after
# the edge at least.
set io_max [expr {0.4 * $clk_period}]
set io_min 0

set_input_delay  -clock clk_i -max $io_max $data_inputs
set_input_delay  -clock clk_i -min $io_min $data_inputs
set_output_delay -clock clk_i -max $io_max $data_outputs
set_output_delay -clock clk_i -min $io_min $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# At the top, rst_ni is asynchronous to clk_i and feeds only the clear pins
# of the reset synchronizer, whose output releases the rest of the design on
# the clock, so it is not timed. A unit built alone gets the synchronized
# reset on its rst_ni, launched by the synchronizer's flop on clk_i, so it is
# timed like any other input and layout checks its release (recovery and
# removal) at every clear pin of the unit.
set reset_port [get_ports rst_ni]
if {[string match aqf_ftl_? [current_design]]} {
  set_false_path -from $reset_port
} else {
  set_input_delay -clock clk_i -max $io_max $reset_port
  set_input_delay -clock clk_i -min $io_min $reset_port
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
}
