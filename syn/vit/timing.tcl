foreach lib $::env(WC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design ag_vit
read_sdc $::env(SDC)

set metric_regs [get_cells -hierarchical *vit_metric_q*]
puts "metric registers: [llength $metric_regs]"
report_checks -path_delay max -from $metric_regs -to $metric_regs -format full_clock_expanded -digits 1
report_checks -path_delay max -group_path_count 3 -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
