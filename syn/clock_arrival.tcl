# Early clock arrival and port hold of a routed unit at one corner.
# Environment: NETLIST, SPEF, SDC, TOP, CORNER and LIB_FILES, as for layout_timing.tcl.

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)
read_spef $::env(SPEF)
set_propagated_clock [all_clocks]
set corner $::env(CORNER)

# Flip-flop clock pins, early and late arrival
set early {}
set late {}
foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock==1"] {
  if {[string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
    continue
  }
  set early_arrival [get_property $pin arrival_min_rise]
  set late_arrival [get_property $pin arrival_max_rise]
  if {$early_arrival eq "" || $late_arrival eq ""} {
    error "no clock arrival at [get_full_name $pin]"
  }
  lappend early $early_arrival
  lappend late $late_arrival
}
if {[llength $early] == 0} {
  error "no flip-flop clock pins"
}
set early [lsort -real $early]
set late [lsort -real $late]
puts "corner $corner flop clock early arrival [llength $early] pins\
  [format %.1f [lindex $early 0]] to [format %.1f [lindex $early end]]"
puts "corner $corner flop clock late arrival [llength $late] pins\
  [format %.1f [lindex $late 0]] to [format %.1f [lindex $late end]]"

# Worst hold to an output and from an input
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
foreach {side ports} [list to_output [list -to [all_outputs]] from_input [list -from $data_inputs]] {
  set paths [find_timing_paths -path_delay min {*}$ports]
  if {[llength $paths] == 0} {
    error "no hold path $side"
  }
  set path [lindex $paths 0]
  puts "corner $corner hold $side [format %.1f [get_property $path slack]]\
    [get_full_name [get_property $path startpoint]] to [get_full_name [get_property $path endpoint]]"
}
