set clk_period 2083

# Port budgets of a unit laid out alone. A path from a flop of one unit to a flop of the next is
# given half the period on each side, so the two layouts together never accept more than one
# period. For hold an input assumes nothing that an output does not guarantee: both are zero.
# A path from an input port straight to an output port is the middle of a path between two other
# units, which no budget of this kind can share out, so it is timed whole in the placed block
# (make pnr-block) and left out of a unit's layout below. The top keeps its own.
set input_max [expr {0.50 * $clk_period}]
set input_min 0.0
set output_max [expr {0.50 * $clk_period}]
set output_min 0.0

create_clock -name clk -period $clk_period [get_ports clk]

# Read addresses that leave hk_crc_out straight from a flop and go through the byte select of the
# hard-decision buffers of hk_iter into a flop. The sender is held to 0.2 T and the receiver given
# the rest, so each pair still adds up to one period.
set flop_fed_max [expr {0.80 * $clk_period}]
set flop_fed_outputs [dict create hk_crc_out {chk_rd_addr* out_rd_addr*}]
set flop_fed_inputs [dict create hk_iter {chk_rd_addr* out_rd_addr*}]

set data_inputs [all_inputs -no_clocks]

# port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]

# A module laid out alone would see its port inputs from the ideal clock, while its own flops
# see the clock tree's insertion delay, so every port-fed flop would need that delay again in
# hold buffers. In the whole block those inputs come from flops on the same tree. The input
# delays are therefore counted from the clock's arrival at one of the module's flops, which is
# zero before the clock tree exists. OpenSTA keeps one reference pin per port and clock, so the
# setup budget takes the same reference. That is never looser than the ideal clock, because
# the capturing flops see the same insertion delay.
#
# The flops that capture a module's outputs sit on the same balanced tree as the module's own,
# so an output budget counted from the ideal clock would be short by the insertion delay on every
# path to an output. The output delays take the same reference pin.
set hold_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set reference {}
if { $hold_reference != "" } {
  set reference [list -reference_pin $hold_reference]
}
set_input_delay -clock clk -max $input_max {*}$reference $data_inputs
set_input_delay -clock clk -min $input_min {*}$reference $data_inputs
set_output_delay -clock clk -max $output_max {*}$reference [all_outputs]
set_output_delay -clock clk -min $output_min {*}$reference [all_outputs]

# the budgets of flop-fed ports, after the general ones
set design $::env(DESIGN_NICKNAME)
if { [dict exists $flop_fed_outputs $design] } {
  set_output_delay -clock clk -max $flop_fed_max {*}$reference \
    [get_ports [dict get $flop_fed_outputs $design]]
}
if { [dict exists $flop_fed_inputs $design] } {
  set_input_delay -clock clk -max [expr {$clk_period - $flop_fed_max}] {*}$reference \
    [get_ports [dict get $flop_fed_inputs $design]]
}

# port to port inside a unit, timed in the placed block
if { $::env(DESIGN_NAME) != "hk_tdec" } {
  set_false_path -from $data_inputs -to [all_outputs]
}
