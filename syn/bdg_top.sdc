# Budgie-BDM constraints, one clock at 425 MHz (ASAP7 times in ps)

set clk_period 2353

# Port budgets as shares of the period
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min 50
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min -50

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
