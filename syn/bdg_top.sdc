# Budgie-BDM constraints, one clock at 425 MHz (ASAP7 times in ps)

set clk_period 2353

# Port budgets as shares of the period
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min 50
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min -50

# Clock insertion delay of the neighbouring register
# Each unit is laid out alone, but in the chip the register on the other side
# of a port hangs on the same clock tree, so its data leaves, and is sampled,
# that much after the ideal edge. Inputs are therefore launched late and
# outputs captured late by the insertion delay, on both the minimum and the
# maximum side. The figures are the earliest flip-flop clock pin of the routed
# DMA unit in OpenSTA with propagated clocks: 152 ps at BC and 267 ps at WC.
# The minimum delays take the BC figure and the maximum delays the WC figure.
set clock_insertion_min 150
set clock_insertion_max 265
set input_delay_max [expr {$input_delay_max + $clock_insertion_max}]
set input_delay_min [expr {$input_delay_min + $clock_insertion_min}]
set output_delay_max [expr {$output_delay_max - $clock_insertion_max}]
set output_delay_min [expr {$output_delay_min - $clock_insertion_min}]

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# PPS is asynchronous to clk and enters through the three-stage synchronizer
if {[llength [get_ports -quiet pps]] > 0} {
  set_false_path -from [get_ports pps]
}
