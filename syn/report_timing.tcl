# Static timing of a synthesized netlist at the slow corner, before layout.
# Environment: NETLIST, TOP, SDC, REPORT_DIR and LIB_FILES (slow corner and macros).

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

set report_dir $::env(REPORT_DIR)
report_checks -path_delay max -group_path_count 20 -format full_clock_expanded \
  -fields {slew cap fanout} -digits 1 > $report_dir/sta_paths.rpt
report_checks -path_delay max -group_path_count 2000 -format end -digits 1 \
  > $report_dir/sta_endpoints.rpt
report_worst_slack -max -digits 1 > $report_dir/sta_wns.rpt
report_tns -digits 1 >> $report_dir/sta_wns.rpt
report_worst_slack -max -digits 1
report_tns -digits 1
