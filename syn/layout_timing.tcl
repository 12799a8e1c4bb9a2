# Setup and hold of a routed unit at one corner, from its netlist and parasitics.
# Environment: NETLIST, SPEF, SDC, TOP, CORNER, REPORT_DIR and LIB_FILES (that corner and macros).

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)
read_spef $::env(SPEF)
set_propagated_clock [all_clocks]

set report_dir $::env(REPORT_DIR)
set corner $::env(CORNER)
report_checks -path_delay max -group_path_count 10 -format full_clock_expanded -digits 1 \
  > $report_dir/layout_setup_$corner.rpt
report_checks -path_delay min -group_path_count 10 -format full_clock_expanded -digits 1 \
  > $report_dir/layout_hold_$corner.rpt

# One line each for scripts/check_layout.py
puts "corner $corner setup [format %.1f [worst_slack -max]]"
puts "corner $corner hold [format %.1f [worst_slack -min]]"
puts "corner $corner setup total [format %.1f [total_negative_slack -max]]"
puts "corner $corner hold total [format %.1f [total_negative_slack -min]]"

# Clock insertion delay: earliest and latest flip-flop clock pin, and the macros
set flop_latency {}
set macro_latency {}
foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock==1"] {
  set arrival [get_property $pin arrival_max_rise]
  if {$arrival eq ""} {
    continue
  }
  if {[string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend macro_latency $arrival
  } else {
    lappend flop_latency $arrival
  }
}
foreach {kind values} [list flop $flop_latency macro $macro_latency] {
  if {[llength $values] > 0} {
    set sorted [lsort -real $values]
    puts "corner $corner clock latency $kind [llength $values] pins\
      [format %.1f [lindex $sorted 0]] to [format %.1f [lindex $sorted end]]"
  }
}
